+incdir+.
jv_pkg.sv
jv_xfm_pkg.sv
jv_sym_pkg.sv
jv_ram_pkg.sv
jv_intra_pkg.sv
jv_ram_1p.sv
jv_ram_1r1w.sv
jv_fifo.sv
jv_rst_sync.sv
jv_regs_div.sv
jv_regs_qt.sv
jv_regs.sv
jv_mbuf.sv
jv_md_lanes.sv
jv_md_count.sv
jv_md_bits.sv
jv_md_ssd.sv
jv_md_cand.sv
jv_md_frame.sv
jv_md_refmap.sv
jv_md_band.sv
jv_md_loss.sv
jv_md_slice.sv
jv_md_decide.sv
jv_md_link.sv
jv_md_feed.sv
jv_md_guard.sv
jv_md.sv
jv_xfm_row.sv
jv_xfm_col.sv
jv_xfm_quant.sv
jv_xfm_dequant.sv
jv_xfm_idct.sv
jv_xfm_inverse.sv
jv_intra_pred.sv
jv_intra_neighbors.sv
jv_intra_sad.sv
jv_intra_line.sv
jv_intra.sv
jv_recw.sv
jv_xfm.sv
jv_sym_load.sv
jv_sym_scan.sv
jv_sym.sv
jv_huff_build_alpha.sv
jv_huff_build_assign.sv
jv_huff_build_canon.sv
jv_huff_build_length.sv
jv_huff_build_merge.sv
jv_huff_build_sort.sv
jv_huff_build_stream.sv
jv_huff_build.sv
jv_huff_dht.sv
jv_huff_hist.sv
jv_huff_index.sv
jv_huff_len.sv
jv_huff_rom.sv
jv_huff_tbl.sv
jv_huff.sv
jv_pack_bits.sv
jv_pack_pkg.sv
jv_pack_hdr_align.sv
jv_pack_hdr.sv
jv_pack_link_hdr.sv
jv_pack_crc.sv
jv_pack_link.sv
jv_pack_out.sv
jv_pack.sv
jv_venc.sv
