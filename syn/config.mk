export PLATFORM = asap7
export DESIGN_NAME ?= jv_venc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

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

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
