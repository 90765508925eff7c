# the units past 40,000 cells are laid out again with their parts as macros, and the block
# with its units as macros, each block from the abstract of its own layout. syn/config.mk
# and syn/Makefile both read these lists.
JV_BLOCKS_jv_regs = jv_regs_div jv_regs_qt_rcp jv_regs_qt_qcol jv_regs_qt_q
JV_BLOCKS_jv_xfm = jv_xfm_row jv_xfm_col jv_xfm_quant jv_xfm_dequant jv_xfm_idct_col \
  jv_xfm_idct_row
JV_BLOCKS_jv_md = jv_md_slice jv_md_bits jv_md_guard jv_md_count jv_md_decide jv_md_cand
JV_BLOCKS_jv_huff = jv_huff_tbl jv_huff_rom jv_huff_len jv_huff_build jv_huff_hist jv_huff_dht
JV_BLOCKS_jv_venc = jv_mbuf jv_recw jv_sym jv_pack jv_intra jv_regs jv_xfm jv_md jv_huff
