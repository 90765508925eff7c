# synthesis and pre-placement timing, run from a folder outside the repository
FLOW_HOME ?= /opt/orfs/flow
REPO ?= $(abspath $(CURDIR)/..)
SYNTH_DIR ?= $(abspath $(REPO)/../build/synth)
CONFIG ?= $(REPO)/syn/config.mk
PYTHON ?= python3
NUM_CORES ?= 4
ORFS = $(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
  WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(NUM_CORES)

.PHONY: synth

synth:
	mkdir -p $(SYNTH_DIR)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(REPO)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	$(PYTHON) $(REPO)/tools/syn_report.py $(SYNTH_DIR)
