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

# the whole block is too large to lay out flat, so each unit gets its own layout, smallest
# first, and the units past 40,000 cells are laid out by their parts (syn/config.mk,
# JV_PARTS) and then with their parts as macros. The block is laid out last with its units
# as macros.
PNR_UNITS ?= jv_mbuf jv_recw jv_sym jv_pack jv_intra
PNR_SPLIT ?= jv_regs jv_xfm jv_md jv_huff
# the blocks of each layout with blocks, JV_BLOCKS_<layout>, from the config's own tree
include $(dir $(CONFIG))blocks.mk
PNR_MODULES ?= $(PNR_UNITS) $(foreach unit,$(PNR_SPLIT),$(JV_BLOCKS_$(unit)) $(unit)) jv_venc
# parts past 40,000 cells that wait for a restructure (README, known issues): not laid out,
# and the summary fails on them as missing
PNR_WAITING ?=
ORFS_UNIT = $(MAKE) -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
  WORK_HOME=$(PNR_DIR)/$* JV_LAYOUT=$* NUM_CORES=$(NUM_CORES)
# a layout is kept while the stamp in its folder matches the module's new synthesis, and a
# layout made earlier is stamped from the tree that it was made from
LAYOUT_SOURCE ?= $(REPO)
ORFS_SCRATCH = $(MAKE) -C $(PNR_DIR)/$*.synth -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_DIR)/$*.synth \
  JV_LAYOUT=$* NUM_CORES=$(NUM_CORES)
STAMP = $(PYTHON) $(REPO)/tools/pnr_stamp.py --flow $(FLOW_HOME)
# a layout with blocks also checks that its grid reaches every block's power pins
WITH_BLOCKS = $(foreach layout,$(PNR_MODULES),$(if $(JV_BLOCKS_$(layout)),$(layout)))
POWER_CHECK = $(if $(JV_BLOCKS_$*),--power-script $(REPO)/syn/pnr_power.tcl)
REPORT = $(PYTHON) $(REPO)/tools/pnr_report.py $(addprefix --with-blocks ,$(WITH_BLOCKS))

.PHONY: synth pnr pnr-report

# one layout at a time, because each takes many gigabytes
.NOTPARALLEL:

synth:
	mkdir -p $(SYNTH_DIR)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(REPO)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) $(REPO)/tools/syn_report.py $(SYNTH_DIR)

# every layout that can run does, a failed one stops only the layouts that contain it, and
# the summary fails on a missing module, so make pnr fails while one still waits
pnr:
	$(MAKE) -k $(addprefix pnr-,$(PNR_MODULES)); status=$$?; \
	$(REPORT) $(addprefix $(PNR_DIR)/,$(PNR_MODULES) $(PNR_WAITING)) && exit $$status

# the summary of the layouts already run
pnr-report:
	$(REPORT) $(addprefix $(PNR_DIR)/,$(PNR_MODULES) $(PNR_WAITING))

# the scratch synthesis becomes the first step of a layout that runs again, and the check
# exits with 3 for a layout that runs
pnr-%:
	rm -rf $(PNR_DIR)/$*.synth
	mkdir -p $(PNR_DIR)/$*.synth
	$(ORFS_SCRATCH) DESIGN_CONFIG=$(CONFIG) synth
	$(STAMP) --config $(CONFIG) --check-script $(REPO)/syn/pnr_check.tcl $(POWER_CHECK) \
	  check $(PNR_DIR)/$* $(PNR_DIR)/$*.synth; \
	case $$? in \
	0) rm -rf $(PNR_DIR)/$*.synth ;; \
	3) rm -rf $(PNR_DIR)/$* && mv $(PNR_DIR)/$*.synth $(PNR_DIR)/$* && \
	  $(ORFS_UNIT) finish && \
	  $(ORFS_UNIT) run RUN_SCRIPT=$(REPO)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_check && \
	  $(if $(POWER_CHECK),$(ORFS_UNIT) run RUN_SCRIPT=$(REPO)/syn/pnr_power.tcl RUN_LOG_NAME_STEM=6_4_power && ) \
	  $(STAMP) --config $(CONFIG) --check-script $(REPO)/syn/pnr_check.tcl $(POWER_CHECK) \
	    write $(PNR_DIR)/$* $(PNR_DIR)/$* ;; \
	*) exit 1 ;; \
	esac

# a layout with blocks runs after each block's layout and abstract
$(foreach layout,$(PNR_SPLIT) jv_venc,$(eval pnr-$(layout): \
  $(addprefix pnr-,$(JV_BLOCKS_$(layout))) $(addprefix abstract-,$(JV_BLOCKS_$(layout)))))

# the abstract of a finished layout, its macro and a timing model at each corner (the flow's
# generate_abstract), renamed after the layout where the layout is a module at given
# parameters. A block that misses its timing still gives its abstract, so that its unit's
# layout times the paths through it, and the summary fails on the block.
ABSTRACT_DIR = $(PNR_DIR)/$*/results/asap7/$*/base
abstract-%:
	test -f $(PNR_DIR)/$*/pnr.stamp || { echo "FAIL: $* has no finished layout"; exit 1; }
	cd $(ABSTRACT_DIR) && { [ $*.lef -nt 6_final.odb ] || $(ORFS_UNIT) do-generate_abstract; }
	cd $(ABSTRACT_DIR) && module=$$(sed -n '/^DESIGN /{s/^DESIGN \(.*\) ;$$/\1/p;q}' 6_final.def) && \
	if [ $$module != $* ]; then \
	  for view in _WC.lib _BC.lib .lef; do \
	    sed "s/\<$$module\>/$*/g" $$module$$view > $*$$view.new && mv $*$$view.new $*$$view || exit 1; \
	  done; \
	fi

# the stamp of a finished layout, from LAYOUT_SOURCE, which must synthesize to its netlist
# a tree that predates the layout names would synthesize the whole block, so it is refused
pnr-stamp-%:
	rm -rf $(PNR_DIR)/$*.synth
	mkdir -p $(PNR_DIR)/$*.synth
	$(ORFS_SCRATCH) DESIGN_CONFIG=$(LAYOUT_SOURCE)/syn/config.mk -s --no-print-directory \
	  print-DESIGN_NICKNAME | grep -qx 'DESIGN_NICKNAME: $*' || \
	  { echo "FAIL: $(LAYOUT_SOURCE) does not lay out $* by that name"; exit 1; }
	$(ORFS_SCRATCH) DESIGN_CONFIG=$(LAYOUT_SOURCE)/syn/config.mk synth
	$(STAMP) --config $(LAYOUT_SOURCE)/syn/config.mk --check-script $(LAYOUT_SOURCE)/syn/pnr_check.tcl \
	  $(if $(JV_BLOCKS_$*),--power-script $(LAYOUT_SOURCE)/syn/pnr_power.tcl) \
	  write $(PNR_DIR)/$* $(PNR_DIR)/$*.synth
	rm -rf $(PNR_DIR)/$*.synth
