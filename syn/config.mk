export PLATFORM = asap7

# the whole block or one of its units, all from the same file list
JV_UNITS = jv_regs jv_mbuf jv_md jv_xfm jv_sym jv_huff jv_pack
export DESIGN_NAME ?= jv_venc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
ifeq ($(filter $(DESIGN_NAME),jv_venc $(JV_UNITS)),)
$(error DESIGN_NAME $(DESIGN_NAME) is neither jv_venc nor a unit of it)
endif

ifndef JV_REPO
JV_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

# sources from the shipped file list
JV_FILELIST ?= $(JV_REPO)/rtl/jv_venc.f
export VERILOG_FILES ?= $(addprefix $(dir $(JV_FILELIST)),$(filter-out +incdir+%,$(shell cat $(JV_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(JV_REPO)/rtl
export VERILOG_DEFINES = -D JV_ASAP7 -D SYNTHESIS
export SDC_FILE ?= $(JV_REPO)/syn/jv_venc.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every macro shape that jv_ram_1p and jv_ram_1r1w can choose
JV_MACROS ?= fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
  fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# the default Huffman set is a constant table of up to 10,752 bits that maps to logic,
# and make elab fails on any writable array over 4,096 bits outside the macros
export SYNTH_MEMORY_MAX_BITS = 10752
export MACRO_PLACE_HALO = 2 2

# floorplan, placement and repair, the same for every unit
# a core at 40 percent leaves room for hold buffers and for the pins of wide unit ports
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
# hold is repaired on estimated wires, so a margin keeps it positive on the extracted ones
export HOLD_SLACK_MARGIN ?= 10
export PRE_CTS_TCL = $(JV_REPO)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JV_REPO)/syn/pnr_repair.tcl
