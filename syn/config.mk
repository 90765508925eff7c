export PLATFORM = asap7

# the whole block, one of its units, or one part of the units that are too large to lay out
# whole, all from the same file list
JV_UNITS = jv_regs jv_mbuf jv_md jv_xfm jv_intra jv_recw jv_sym jv_huff jv_pack
# jv_regs_qt, jv_xfm_inverse and jv_md_link stay here for their synthesis figures, past
# 40,000 cells, and the parts of jv_intra and jv_md_feed for theirs, which are not laid out
# alone
JV_PARTS = jv_regs_div jv_regs_qt jv_regs_qt_q jv_regs_qt_qcol jv_regs_qt_rcp \
  jv_xfm_row jv_xfm_col jv_xfm_quant jv_xfm_inverse jv_xfm_dequant jv_xfm_idct_col \
  jv_xfm_idct_row \
  jv_intra_line jv_intra_sad jv_intra_pred jv_intra_neighbors \
  jv_md_link jv_md_cand jv_md_decide jv_md_count jv_md_guard jv_md_bits jv_md_slice \
  jv_md_feed \
  jv_huff_hist jv_huff_build jv_huff_tbl jv_huff_len jv_huff_dht jv_huff_rom

# a part is named by its layout; where its module is instantiated with other parameters
# than its defaults, the layout names the module and the parameters of that instance
# jv_regs_qt: the two copies of the quantization table, and the eight rows of the
# quantization entries by column and of the reciprocals, one layout for each shape
JV_MODULE_jv_regs_qt_q = jv_ram_1r1w
JV_PARAMS_jv_regs_qt_q = DEPTH 256 WIDTH 8
JV_MODULE_jv_regs_qt_qcol = jv_ram_1r1w
JV_PARAMS_jv_regs_qt_qcol = DEPTH 32 WIDTH 8
JV_MODULE_jv_regs_qt_rcp = jv_ram_1r1w
JV_PARAMS_jv_regs_qt_rcp = DEPTH 32 WIDTH 21
# jv_xfm: META_W is meta_t of jv_xfm, the row index and jv_xfm_tag_t, 3 + 8 bits; it must
# follow jv_xfm_tag_t
JV_PARAMS_jv_xfm_row = IN_W 9 OUT_W 20 SHIFT 9 META_W 11
JV_PARAMS_jv_xfm_col = META_W 11
JV_PARAMS_jv_xfm_quant = META_W 11
# jv_xfm_inverse: META_W is its own meta_t, also the row index and jv_xfm_tag_t, so it must
# follow jv_xfm_tag_t too, and the widths and shifts are DEQ_W, INV_H_W, INV_W,
# INV_FIRST_SHIFT and INV_SECOND_SHIFT of jv_pkg
JV_PARAMS_jv_xfm_dequant = META_W 11
# inverse column pass
JV_MODULE_jv_xfm_idct_col = jv_xfm_idct
JV_PARAMS_jv_xfm_idct_col = IN_W 13 OUT_W 20 SHIFT 13 META_W 11
# inverse row pass
JV_MODULE_jv_xfm_idct_row = jv_xfm_idct
JV_PARAMS_jv_xfm_idct_row = IN_W 20 OUT_W 17 SHIFT 24 META_W 11

# make pnr names the layout in JV_LAYOUT, and DESIGN_NAME alone still names a module
ifdef JV_LAYOUT
export DESIGN_NICKNAME = $(JV_LAYOUT)
export DESIGN_NAME = $(or $(JV_MODULE_$(JV_LAYOUT)),$(JV_LAYOUT))
JV_BLOCKS = $(JV_BLOCKS_$(JV_LAYOUT))
else
export DESIGN_NAME ?= jv_venc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
JV_LAYOUT = $(DESIGN_NICKNAME)
endif
ifeq ($(filter $(JV_LAYOUT),jv_venc $(JV_UNITS) $(JV_PARTS)),)
$(error layout $(JV_LAYOUT) is neither jv_venc nor a unit of it nor a part of a unit)
endif
ifneq ($(JV_PARAMS_$(JV_LAYOUT)),)
export VERILOG_TOP_PARAMS = $(JV_PARAMS_$(JV_LAYOUT))
endif

ifndef JV_REPO
JV_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

# the blocks of the layouts with blocks, which syn/Makefile orders its layouts by
include $(JV_REPO)/syn/blocks.mk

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
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _WC.lib,$(JV_ABSTRACTS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _BC.lib,$(JV_ABSTRACTS))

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
# with halos of 2 um the macro placer lined the core edges of jv_md_decide, jv_md_cand and
# jv_regs with macros, and the hold buffers of the pins along them found no site (DPL-0036).
# A 10 um halo keeps macros that far from the edges and from each other, and only its inner
# 2 um is closed to cells.
JV_WIDE_HALO = jv_md_decide jv_md_cand jv_regs jv_xfm jv_md jv_huff jv_venc
ifneq ($(filter $(JV_LAYOUT),$(JV_WIDE_HALO)),)
export MACRO_PLACE_HALO = 10 10
export MACRO_BLOCKAGE_HALO = 2
endif

# floorplan, placement and repair, the same for every module but the utilizations below
# a core at 40 percent leaves room for hold buffers and for the pins of wide unit ports
# jv_huff_tbl is 14 small macros and few cells: at 40 percent their halos take 80 percent of
# the core and the power grid finds no channel between them (PDN-0179)
JV_UTILIZATION_jv_huff_tbl = 20
# at 40 percent the macros of the unit layouts took the rows next to the pins, and detailed
# placement found no site for the output buffers of jv_regs (DPL-0036)
JV_UTILIZATION_jv_regs = 25
# with the wide halos the macros of jv_md_decide did not fit a core at 40 percent (MPL-0004)
JV_UTILIZATION_jv_md_decide = 25
JV_UTILIZATION_jv_md_cand = 25
JV_UTILIZATION_jv_xfm = 25
JV_UTILIZATION_jv_md = 25
JV_UTILIZATION_jv_huff = 25
JV_UTILIZATION_jv_venc = 25
export CORE_UTILIZATION ?= $(or $(JV_UTILIZATION_$(JV_LAYOUT)),40)
export PLACE_DENSITY ?= 0.60
# hold is repaired on estimated wires, so a margin keeps it positive on the extracted ones
# jv_recw ended 1 ps short of hold at BC with 10 ps on its first layout
JV_HOLD_MARGIN_jv_recw = 25
export HOLD_SLACK_MARGIN ?= $(or $(JV_HOLD_MARGIN_$(JV_LAYOUT)),10)
export PRE_CTS_TCL = $(JV_REPO)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JV_REPO)/syn/pnr_repair.tcl
# a part or a unit laid out whole becomes a macro of a larger layout, so it routes no higher
# than M6 and leaves M7 to the straps that reach its M6 power stripes. A layout with blocks
# routes on M7 beside its own straps, which the layout above reaches on M8.
ifeq ($(JV_BLOCKS)$(filter jv_venc,$(JV_LAYOUT)),)
export MAX_ROUTING_LAYER = M6
endif

# a layout with blocks finds each block's abstract in the block's layout folder beside its
# own (make -C syn abstract-<block>). Synthesis types each instance as its block in
# syn/pnr_blocks.tcl, because the flow's black boxes from ADDITIONAL_LIBS fail on an
# instance with parameters.
ifneq ($(JV_BLOCKS),)
JV_PNR_DIR ?= $(abspath $(WORK_HOME)/..)
JV_ABSTRACTS = $(foreach block,$(JV_BLOCKS),$(JV_PNR_DIR)/$(block)/results/$(PLATFORM)/$(block)/base/$(block))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(JV_ABSTRACTS))
export JV_BLOCK_LIBS = $(addsuffix _$(CORNER).lib,$(JV_ABSTRACTS))
export JV_BLOCK_MODULES = $(foreach block,$(JV_BLOCKS),$(block) $(or $(JV_MODULE_$(block)),$(block)) {$(JV_PARAMS_$(block))})
export SYNTH_CANONICALIZE_TCL = $(JV_REPO)/syn/pnr_blocks.tcl
# an abstract has no GDS, so the blocks stay empty in the merged GDS
export GDS_ALLOW_EMPTY = fake.*|jv_.*
# a grid whose straps cross the power stripes of the blocks on the layer above them
export PDN_TCL = $(JV_REPO)/syn/pnr_grid.tcl
endif
