# synthesis, pre-placement timing and unit layouts, run from folders outside the repository
FLOW_HOME ?= /opt/orfs/flow
REPO ?= $(abspath $(CURDIR)/..)
SYNTH_DIR ?= $(abspath $(REPO)/../build/synth)
PNR_DIR ?= $(abspath $(REPO)/../build/pnr)
CONFIG ?= $(REPO)/syn/config.mk
PYTHON ?= python3
NUM_CORES ?= 4
ORFS = $(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
  WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(NUM_CORES)

# the whole block is too large to lay out, so each unit gets its own layout, smallest first
PNR_UNITS ?= jv_mbuf jv_sym jv_pack jv_md jv_regs jv_xfm jv_huff
ORFS_UNIT = $(MAKE) -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
  WORK_HOME=$(PNR_DIR)/$* DESIGN_NAME=$* NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr

# one layout at a time, because each takes many gigabytes
.NOTPARALLEL:

synth:
	mkdir -p $(SYNTH_DIR)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(REPO)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) $(REPO)/tools/syn_report.py $(SYNTH_DIR)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) $(REPO)/tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

pnr-%:
	mkdir -p $(PNR_DIR)/$*
	$(ORFS_UNIT) finish
	$(ORFS_UNIT) run RUN_SCRIPT=$(REPO)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_check
