# build outputs, one folder per parallel run
BUILD ?= build
PYTHON ?= python3
TOP ?= jv_venc
FILELIST ?= rtl/jv_venc.f
SUITES ?= dv/suites.txt
JOBS ?= 2
SEED ?= 1
MUTANTS ?= dv/mutants/table.tsv
SYNTH_DIR ?= $(abspath $(CURDIR)/../build/synth)
PNR_DIR ?= $(abspath $(CURDIR)/../build/pnr)
FLOW_HOME ?= /opt/orfs/flow
NETLIST ?= $(SYNTH_DIR)/results/asap7/$(TOP)/base/1_2_yosys.v

VERILATOR ?= verilator
SLANG ?= slang
MACRO_MODELS := $(sort $(wildcard syn/models/*.v))
# a width cast in parameterized code is the same type for some parameter values,
# and a default arm under unique case keeps outputs assigned for illegal values
SLANG_FLAGS := --quiet -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror
LINT_CONTROL := $(wildcard rtl/lint/verilator.vlt)

.PHONY: all lint elab test test-long coverage mutants formal model synth pnr gatesim clean

all: lint elab test

lint:
	for file in $(wildcard rtl/*.sv dv/top/*.sv dv/unit/*/*.sv formal/*.sv); do verible-verilog-format --verify $$file || exit 1; done
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_CONTROL) -F $(FILELIST)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -F $(FILELIST)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -DJV_ASAP7 -DSYNTHESIS $(MACRO_MODELS) -F $(FILELIST)

# flop build, then the macro build with the macros as black boxes
elab:
	tools/elab.sh $(TOP) $(FILELIST) $(BUILD)/elab
	tools/elab.sh $(TOP) $(FILELIST) $(BUILD)/elab_asap7 -DJV_ASAP7 $(addprefix --blackboxed-module ,$(basename $(notdir $(MACRO_MODELS)))) $(MACRO_MODELS)

test:
	JV_MODEL_BUILD=$(abspath $(BUILD))/model $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests
	$(PYTHON) dv/common/run_suites.py --suites $(SUITES) --build $(abspath $(BUILD))/test --jobs $(JOBS) --seed $(SEED)

# the full 4096x2176 frames, outside CI
test-long:
	$(PYTHON) dv/common/run_suites.py --suites dv/suites_long.txt --build $(abspath $(BUILD))/test-long --jobs $(JOBS) --seed $(SEED)

# line and branch coverage of rtl/ under the top suites, outside CI
coverage:
	$(PYTHON) tools/coverage.py --build $(abspath $(BUILD))/coverage --jobs $(JOBS) --seed $(SEED)

mutants:
	$(PYTHON) tools/run_mutants.py --table $(MUTANTS) --build $(abspath $(BUILD))/mutants --jobs $(JOBS)

# proofs at small sizes, outside CI; sby exits non-zero on a failed, undecided or timed-out proof
formal:
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_pack_bits jv_pack_bits.sby
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_huff_build_canon jv_huff_build_canon.sby legal
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_guard_check jv_md_guard.sby check
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_guard_prove jv_md_guard.sby prove
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_guard_cover jv_md_guard.sby cover
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_refmap_prove jv_md_refmap.sby prove
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_refmap_cover jv_md_refmap.sby cover
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_decide_prove jv_md_decide.sby prove
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_decide_cover jv_md_decide.sby cover
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_band_prove jv_md_band.sby prove
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_band_wide jv_md_band.sby wide
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_band_cover jv_md_band.sby cover
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_loss_bmc jv_md_loss.sby bmc
	cd formal && sby -f -d $(abspath $(BUILD))/formal/jv_md_loss_cover jv_md_loss.sby cover

# Murphi models of recovery, outside CI; fails on an error, an unreached cover, a failed build or the time limit
MODEL_TIME ?= 300
model:
	tools/model.sh $(abspath $(BUILD))/model $(MODEL_TIME)

synth:
	$(MAKE) -C syn synth FLOW_HOME=$(FLOW_HOME) SYNTH_DIR=$(SYNTH_DIR) REPO=$(CURDIR) PYTHON=$(PYTHON)

# unit by unit layout to routing and final report, outside CI, one work folder per unit
pnr:
	$(MAKE) -C syn pnr FLOW_HOME=$(FLOW_HOME) PNR_DIR=$(PNR_DIR) REPO=$(CURDIR) PYTHON=$(PYTHON)

# the make synth netlist in Icarus from unknown state, outside CI
gatesim:
	$(PYTHON) tools/gatesim.py --netlist $(NETLIST) --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --build $(abspath $(BUILD))/gatesim

clean:
	rm -rf $(BUILD)
