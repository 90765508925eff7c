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

# the whole block is too large to lay out, so each unit gets its own layout, smallest first,
# and the units past 40,000 cells are laid out by their parts (syn/config.mk, JV_PARTS)
PNR_UNITS ?= jv_mbuf jv_recw jv_sym jv_pack jv_intra
# jv_regs_qt is laid out as its shapes of jv_ram_1r1w, each once for all its copies
PNR_PARTS ?= jv_regs_div jv_regs_qt_rcp jv_regs_qt_qcol jv_regs_qt_q \
  jv_xfm_row jv_xfm_col jv_xfm_quant jv_xfm_dequant jv_xfm_idct_col jv_xfm_idct_row \
  jv_md_slice jv_md_bits jv_md_guard jv_md_count jv_md_decide jv_md_cand \
  jv_huff_tbl jv_huff_rom jv_huff_len jv_huff_build jv_huff_hist jv_huff_dht
PNR_MODULES ?= $(PNR_UNITS) $(PNR_PARTS)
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

.PHONY: synth pnr pnr-report

# one layout at a time, because each takes many gigabytes
.NOTPARALLEL:

synth:
	mkdir -p $(SYNTH_DIR)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(REPO)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) $(REPO)/tools/syn_report.py $(SYNTH_DIR)

# the summary fails on a missing module, so make pnr fails while one still waits
pnr: $(addprefix pnr-,$(PNR_MODULES))
	$(PYTHON) $(REPO)/tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_MODULES) $(PNR_WAITING))

# the summary of the layouts already run
pnr-report:
	$(PYTHON) $(REPO)/tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_MODULES) $(PNR_WAITING))

# the scratch synthesis becomes the first step of a layout that runs again, and the check
# exits with 3 for a layout that runs
pnr-%:
	rm -rf $(PNR_DIR)/$*.synth
	mkdir -p $(PNR_DIR)/$*.synth
	$(ORFS_SCRATCH) DESIGN_CONFIG=$(CONFIG) synth
	$(STAMP) --config $(CONFIG) --check-script $(REPO)/syn/pnr_check.tcl \
	  check $(PNR_DIR)/$* $(PNR_DIR)/$*.synth; \
	case $$? in \
	0) rm -rf $(PNR_DIR)/$*.synth ;; \
	3) rm -rf $(PNR_DIR)/$* && mv $(PNR_DIR)/$*.synth $(PNR_DIR)/$* && \
	  $(ORFS_UNIT) finish && \
	  $(ORFS_UNIT) run RUN_SCRIPT=$(REPO)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_check && \
	  $(STAMP) --config $(CONFIG) --check-script $(REPO)/syn/pnr_check.tcl \
	    write $(PNR_DIR)/$* $(PNR_DIR)/$* ;; \
	*) exit 1 ;; \
	esac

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
	  write $(PNR_DIR)/$* $(PNR_DIR)/$*.synth
	rm -rf $(PNR_DIR)/$*.synth
