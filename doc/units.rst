Joist-VENC unit interfaces
==========================

jv_venc is built from seven units and four common blocks, connected by valid/ready handshakes, fixed-latency reads and one-cycle pulses. Types and widths are those of jv_pkg. Every valid/ready pair transfers in a cycle in which both are high, and a valid, once raised, stays high with its payload stable until the transfer. A fixed-latency read returns its data the given number of cycles after the cycle in which the request is presented, with no handshake.

Common blocks
-------------

.. list-table:: Wrappers
   :header-rows: 1

   * - module
     - parameters
     - ports
     - behaviour
   * - jv_ram_1p
     - DEPTH, WIDTH
     - clk_i, en_i, we_i, addr_i, wdata_i, rdata_o
     - one port, read latency 1, rdata_o holds its value until the next read, a write returns no data
   * - jv_ram_1r1w
     - DEPTH, WIDTH
     - clk_i, wr_en_i, wr_addr_i, wr_data_i, rd_en_i, rd_addr_i, rd_data_o
     - one write and one read port, read latency 1, a read of the address written in the same cycle returns the old contents
   * - jv_fifo
     - WIDTH, DEPTH
     - clk_i, rst_ni, in_valid_i, in_ready_o, in_data_i, out_valid_o, out_ready_i, out_data_o, count_o
     - first-word fall-through, in_ready_o low when full, held in jv_ram_1r1w above 4,096 bits and in flops otherwise
   * - jv_rst_sync
     - none
     - clk_i, rst_ni, rst_no
     - asynchronous assertion, deassertion after two rising edges

The code table of jv_huff is ``u_huff.u_code.g_half[h].u_ram`` for half h. Its word holds the parity bit in bit 21, the code in bits 20:5 and the length in bits 4:0, at the index of the table's base (0 luma DC, 12 luma AC, 174 chroma DC, 186 chroma AC, 348 side) plus the symbol's position: the category for DC, EOB at 0, ZRL at 1 and run x 10 + size + 1 for AC, and the symbol value for the side table. Tests reach it through ``mem_q``.

A RAM of more than 4,096 bits, or a jv_ram_1r1w of any size whose parameter MACRO is 1, is built from ASAP7 fakeram or fakeregfile macros when the define JV_ASAP7 is set, tiled in depth and width from the shapes the platform provides. Otherwise, and in simulation, the wrapper holds the contents in a register array named ``mem_q`` that a testbench can read and write through the hierarchy. RAM contents are not reset.

Top-level wiring
----------------

jv_venc instantiates jv_rst_sync, jv_regs, jv_mbuf, jv_md, jv_xfm, jv_sym, jv_huff and jv_pack, and connects them by name as below. The events of all units are gathered into one jv_event_t for jv_regs.

The loss-report input is served by jv_md, whose loss_ready_o drives the top-level loss_ready_o. jv_venc ANDs both loss_valid_i towards jv_md and loss_ready_o with init_done_o, so no report is transferred before the reset sweep has ended, and jv_regs sees the same transfer as the port. jv_md's loss_busy_o goes to jv_mbuf, its resend_o and left_map_o to jv_pack, and its loss_pending_o, lost_hdr_o, band_o, ev_loss_err_o and ev_loss_intra_o to jv_regs.

.. list-table:: jv_regs
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - apb_*, irq_o
     - 
     - 
     - the top-level ports of the same names
   * - loss_valid_i, loss_ready_i
     - in
     - logic
     - the top-level loss_valid_i and loss_ready_o, a transfer raises EVENT.LOSS at its edge
   * - axi_bvalid_i, axi_bready_o, axi_bresp_i
     - in, out, in
     - 
     - the top-level B channel, accepted once reset has ended
   * - init_done_o
     - out
     - logic
     - reset sweep finished, every unit gates its ready outputs with it
   * - sweep_valid_o, sweep_index_o
     - out
     - logic, [7:0]
     - one index per cycle, 0 to 255, for the histogram clear after reset
   * - frame_start_i
     - in
     - logic
     - pulse from jv_mbuf, the shadow is loaded at the end of this cycle
   * - frame_open_i
     - in
     - logic
     - from jv_mbuf, locks the quantization bank named in desc_o
   * - frame_begin_o
     - out
     - logic
     - frame_start_i delayed by one cycle, the first cycle with the new desc_o
   * - desc_o
     - out
     - jv_desc_t
     - shadowed descriptor of the open frame
   * - rcp_rd_en_i, rcp_rd_table_i, rcp_rd_col_i
     - in
     - logic, logic, [2:0]
     - reciprocal read of column u of table 0 (luma) or 1 (chroma) in the shadowed bank
   * - rcp_rd_data_o
     - out
     - [7:0][RCP_W-1:0]
     - latency 1, element v is the reciprocal of entry k = 8v + u
   * - qt_rd_en_i, qt_rd_table_i, qt_rd_index_i
     - in
     - logic, logic, [5:0]
     - entry read in natural order from the shadowed bank
   * - qt_rd_data_o
     - out
     - [7:0]
     - latency 1
   * - event_i
     - in
     - jv_event_t
     - one-cycle event pulses from the units
   * - slice_bits_valid_i, slice_bits_i
     - in
     - logic, [31:0]
     - from jv_md at the end of each slice
   * - slice_bytes_valid_i, slice_bytes_i
     - in
     - logic, [31:0]
     - from jv_pack at the end of each slice packet
   * - build_cycles_valid_i, build_cycles_i
     - in
     - logic, [31:0]
     - from jv_huff at the end of each build
   * - fb_bound_valid_i, fb_bound_i
     - in
     - logic, [31:0]
     - from jv_md after each frame-start check
   * - build_busy_i, set_pending_i, cur_set_i
     - in
     - logic, logic, jv_set_e
     - status from jv_huff
   * - loss_pending_i, lost_hdr_i
     - in
     - logic
     - STATUS.LOSS_BUSY and STATUS.LOST_HDR from jv_md
   * - band_i
     - in
     - jv_band_t
     - band of the last accepted link frame from jv_md, read as REFRESH_POS (first in FIRST, band in BAND), first always below 256

.. list-table:: jv_mbuf
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - rec_tvalid_i, rec_tready_o, rec_tdata_i, rec_tlast_i
     - 
     - 
     - the record input
   * - init_done_i
     - in
     - logic
     - from jv_regs
   * - frame_start_o
     - out
     - logic
     - pulse, a held start-of-frame header beat starts a frame
   * - frame_open_o
     - out
     - logic
     - from the frame-start cycle until frame_done_i, or until a reject verdict
   * - desc_i, frame_begin_i
     - in
     - 
     - from jv_regs
   * - build_busy_i
     - in
     - logic
     - from jv_huff, a frame cannot start while it is high
   * - loss_busy_i
     - in
     - logic
     - from jv_md, a loss report is being widened and a frame cannot start while it is high
   * - frame_done_i
     - in
     - logic
     - pulse from jv_pack, the last beat of the open frame has left
   * - verdict_valid_i, verdict_reject_i
     - in
     - logic, logic
     - pulse from jv_md after the frame-start check
   * - abort_i
     - in
     - logic
     - pulse from jv_pack, a parity error ended the frame
   * - hdr_done_i, md_idle_i, sym_le1_i
     - in
     - logic
     - slice-end gate conditions
   * - job_valid_o, job_ready_i, job_o
     - out, in, out
     - logic, logic, jv_job_t
     - one job per MCU position of the frame in raster order, then nothing, or a JOB_ABORT after an abort. A position without a stored record is a JOB_FILL in a JPEG frame and a JOB_DROP in a link frame.
   * - slot_rd_en_i, slot_rd_slot_i, slot_rd_beat_i
     - in
     - logic, logic, [4:0]
     - sample beat read, beat 0 is the first sample beat
   * - slot_rd_data_o
     - out
     - [127:0]
     - latency 1
   * - slot_free_i, slot_free_id_i
     - in
     - logic, logic
     - pulse from jv_md, the slot of a JOB_MCU has been read
   * - ev_short_o, ev_long_o, ev_order_o, ev_cut_o, ev_extra_o
     - out
     - logic
     - event pulses

In a link frame a record error ends the open slice, as the specification gives in section "Errors in the link mode". jv_mbuf then queues a JOB_DROP for each remaining position of the slice, one per cycle while the job queue has space, with the position flags of any other job and slot 0. Headers wait until the last drop has been queued, so every record is judged against the position after the dropped ones. A dropped position holds no record and passes the slice-end gate at once. The first dropped position of the latest early end is kept for the rest of the frame, and a later record behind the next position but at or after it is discarded without an event.

.. list-table:: jv_md
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i, frame_begin_i
     - in
     - 
     - from jv_regs
   * - verdict_valid_o, verdict_reject_o
     - out
     - logic
     - pulse, result of the frame-start check, at least two cycles after frame_begin_i
   * - job_valid_i, job_ready_o, job_i
     - 
     - 
     - jobs from jv_mbuf
   * - slot_rd_*, slot_free_*
     - 
     - 
     - record slot access in jv_mbuf
   * - xfm_in_valid_o, xfm_in_row_o, xfm_in_tag_o
     - out
     - logic, [7:0][RESID_W-1:0], jv_xfm_tag_t
     - one row of eight signed samples, element x is column x, level-shifted by 128 in the JPEG mode
   * - xfm_out_valid_i, xfm_out_col_i, xfm_out_u_i, xfm_out_tag_i
     - in
     - logic, [7:0][COEF_W-1:0], [2:0], jv_xfm_tag_t
     - quantized column u, element v is row v
   * - len_rd_valid_o, len_rd_dflt_o, len_rd_table_o, len_rd_symbol_o
     - out
     - [3:0], [3:0], [3:0] jv_table_e, [3:0][7:0]
     - four length look-up lanes, dflt selects the default set instead of the current one
   * - len_rd_len_i
     - in
     - [3:0][4:0]
     - latency 2, 0 for a symbol outside the table
   * - pk_mcu_done_i, pk_data_bits_i
     - in
     - logic, [31:0]
     - from jv_pack
   * - cs_wr_en_o, cs_wr_slot_o, cs_wr_block_o, cs_wr_u_o, cs_wr_col_o
     - out
     - logic, logic, [2:0], [2:0], [7:0][COEF_W-1:0]
     - coefficient slot write, one column per cycle
   * - cs_free_i
     - in
     - [1:0]
     - from jv_sym, coefficient slots free for writing
   * - cs_commit_valid_o, cs_commit_ready_i, cs_commit_o
     - 
     - logic, logic, jv_mcu_info_t
     - hand a written slot to jv_sym, slots in strict alternation from slot 0
   * - md_idle_o
     - out
     - logic
     - no job in hand
   * - slice_bits_valid_o, slice_bits_o, fb_bound_valid_o, fb_bound_o
     - out
     - 
     - to jv_regs
   * - ev_reject_o, ev_fallback_o
     - out
     - logic
     - event pulses

.. list-table:: jv_xfm
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - in_valid_i, in_row_i, in_tag_i
     - in
     - 
     - rows y = 0 to 7 of a block in order, one per cycle at most, gaps allowed, no backpressure
   * - out_valid_o, out_col_o, out_u_o, out_tag_o
     - out
     - 
     - columns u = 0 to 7 of the quantized block in eight consecutive cycles, column 0 exactly 12 cycles after the cycle of the block's last row, tag as given with its rows
   * - rcp_rd_en_o, rcp_rd_table_o, rcp_rd_col_o, rcp_rd_data_i
     - 
     - 
     - reciprocal reads from jv_regs, table from the tag's chroma bit

.. list-table:: jv_sym
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i, frame_begin_i
     - in
     - 
     - from jv_regs
   * - cs_wr_*, cs_free_o, cs_commit_*
     - 
     - 
     - coefficient slots, written by jv_md, in a link frame an MCU_FILL or MCU_FALLBACK commit is coded as a fallback MB whatever mb_type says, and modes[b] is the mode of luma block b. An MCU_DROP commit takes no slot and leaves the slot order as it is
   * - sym_valid_o, sym_ready_i, sym_o
     - out, in, out
     - logic, logic, jv_sym_t
     - symbol stream to jv_pack, with an SK_ROW_END after every MCU row of a JPEG frame and after the last MB of every slice of a link frame. A dropped MB is one SK_RAW item of no bits with mcu_last set
   * - sym_row_o, sym_dflt_o
     - out
     - [MCU_W-1:0], logic
     - mcu_y and dflt_set of the MB the symbol belongs to, for an SK_ROW_END those of the slice's last MB, part of the symbol's payload
   * - hist_valid_o, hist_ready_i, hist_table_o, hist_symbol_o
     - out, in, out, out
     - logic, logic, jv_table_e, [7:0]
     - one histogram event per SK_CODE symbol, in symbol order
   * - hist_frame_end_o
     - out
     - logic
     - pulse after the last event of a frame, also after an aborted frame's SK_ABORT
   * - sym_le1_o
     - out
     - logic
     - at most one committed MCU not yet fully emitted

cs_commit_ready_o depends on the kind of the offered commit. An MCU_DROP commit needs no free slot, but it is accepted only while no committed slot waits to be read, which keeps the MBs in commit order. With sym_ready_i high, jv_sym passes two dropped MBs in three cycles.

.. list-table:: jv_huff
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - sweep_valid_i, sweep_index_i
     - in
     - 
     - histogram clear after reset
   * - desc_i, frame_begin_i
     - in
     - 
     - set selection takes effect at the end of the frame_begin_i cycle
   * - hist_valid_i, hist_ready_o, hist_table_i, hist_symbol_i, hist_frame_end_i
     - 
     - 
     - histogram events from jv_sym
   * - parity_err_i
     - in
     - logic
     - pulse from ev_parity_o of jv_pack, the default set becomes current at the next frame start
   * - build_busy_o
     - out
     - logic
     - high from the cycle after hist_frame_end_i of a frame with adaptation until the build and the clear of the bank read are finished
   * - lk_valid_i, lk_dflt_i, lk_table_i, lk_symbol_i
     - in
     - logic, logic, jv_table_e, [7:0]
     - code look-up, one per cycle, in the default set when lk_dflt_i is set and in the current set otherwise
   * - lk_code_o, lk_len_o, lk_perr_o
     - out
     - [15:0], [4:0], logic
     - latency 2, code right-aligned, parity error flag
   * - len_rd_*
     - 
     - 
     - four length lanes for jv_md
   * - dht_rd_en_i, dht_rd_table_i, dht_rd_index_i
     - in
     - logic, [1:0], [7:0]
     - DHT bytes of JPEG table 0 to 3 of the current set, index 0 to 15 are BITS for lengths 1 to 16, then HUFFVAL
   * - dht_rd_data_o
     - out
     - [7:0]
     - latency 2
   * - dht_count_o
     - out
     - [3:0][7:0]
     - number of HUFFVAL bytes of each JPEG table in the current set
   * - cur_set_o, set_pending_o, build_cycles_valid_o, build_cycles_o, ev_build_done_o
     - out
     - 
     - status

jv_huff contains jv_huff_hist and jv_huff_build. jv_huff_hist keeps the two histogram banks. jv_huff_build reads the bank of the finished frame through jv_huff_hist, clears it, and writes the result into the back half through the ports below.

.. list-table:: jv_huff_build result ports
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - start_i
     - in
     - logic
     - pulse, build into the back half that jv_huff selects
   * - busy_o, done_o
     - out
     - logic, logic
     - busy until the last result write and the bank clear, done is a pulse
   * - code_wr_valid_o, code_wr_table_o, code_wr_symbol_o, code_wr_code_o, code_wr_len_o
     - out
     - logic, jv_table_e, [7:0], [15:0], [4:0]
     - one code table entry per cycle, every symbol of each alphabet
   * - dht_wr_valid_o, dht_wr_table_o, dht_wr_index_o, dht_wr_data_o
     - out
     - logic, jv_table_e, [7:0], [7:0]
     - BITS and HUFFVAL bytes in the layout of the DHT read port
   * - hist_rd_*
     - 
     - 
     - bank read port of jv_huff_hist with its clear flag, defined by that unit

.. list-table:: jv_pack
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i, frame_begin_i
     - in
     - 
     - from jv_regs
   * - verdict_valid_i, verdict_reject_i
     - in
     - 
     - a passed check starts the frame-header packet
   * - set_id_i, set_changed_i
     - in
     - [SET_ID_W-1:0], logic
     - from jv_huff, the identifier written into the link frame header and into each slice header whose first symbol has sym_dflt_i low, and the pulse after which the next link frame header carries the code lengths
   * - resend_i
     - in
     - logic
     - from jv_md, the link frame header carries the code lengths even when the set has not changed. It is taken from the verdict cycle until the header issues byte 139, at least 139 cycles later, and is low during a JPEG frame header
   * - left_map_i
     - in
     - [MAX_MB_COLS-1:0]
     - from jv_md, the left map of the link frame, bit x for MB column x, stable from the cycle after the verdict while the header is sent
   * - sym_valid_i, sym_ready_o, sym_i, sym_row_i, sym_dflt_i
     - 
     - 
     - symbols from jv_sym
   * - lk_*, dht_*, qt_rd_*
     - 
     - 
     - table reads, including the code lengths of a link frame header through lk_*, lk_dflt_o is sym_dflt_i of the symbol looked up in a link frame and low for the header's reads and in the JPEG mode
   * - bs_*
     - 
     - 
     - the bitstream output
   * - hdr_done_o
     - out
     - logic
     - the frame-header packet of the open frame has left, cleared by frame_begin_i
   * - frame_done_o
     - out
     - logic
     - pulse when the last beat of a frame has left, for an aborted frame once its terminating symbol has also arrived
   * - abort_o
     - out
     - logic
     - pulse to jv_mbuf when a parity error ends the frame, which a failing look-up does in a JPEG frame and a failing code-length read of a link frame header does after the header packet
   * - ev_parity_o
     - out
     - logic
     - pulse to jv_huff and as the event, with abort_o and on the first failing look-up of MB data in each link slice
   * - lost_o
     - out
     - jv_rows_t
     - for a link slice whose MB data a parity error ended, sym_row_i of its first and of its last symbol, valid for one cycle, three cycles after the cycle in which its SK_ROW_END is taken
   * - pk_mcu_done_o, pk_data_bits_o
     - out
     - logic, [31:0]
     - pulse for every accepted symbol with mcu_last, in symbol order, with D of the open slice through that MCU (specification, section "Rate guard"), also while a frame is dropped after a parity error, when the value is undefined. The dropped symbols of a link slice add nothing to D
   * - slice_bytes_valid_o, slice_bytes_o
     - out
     - 
     - bytes of each finished slice packet
   * - ev_frame_done_o
     - out
     - logic
     - event pulse, equal to frame_done_o for frames that were not aborted

Histogram and builder ports
---------------------------

jv_huff_hist holds two histogram banks. One counts the events of the open frame and the other holds the counts of the finished frame for the builder. swap_i exchanges the two at the end of its cycle, and an event accepted in the same cycle still counts into the old counting bank. Events on the same entry may follow each other in consecutive cycles. The builder reads every count of the held bank once with the clear flag set, so the held bank is zero again when the build ends. The sweep after reset clears both banks, and hist_ready_o and rd_ready_o are low until it has written index 255.

.. list-table:: jv_huff_hist
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - sweep_valid_i, sweep_index_i
     - in
     - logic, [7:0]
     - from jv_regs, clears the entries at sweep_index_i in both banks
   * - hist_valid_i, hist_ready_o, hist_table_i, hist_symbol_i
     - in, out, in, in
     - logic, logic, jv_table_e, [7:0]
     - one event per cycle into the counting bank, counts saturate at 2^24 - 1, an event whose symbol is outside the alphabet of its table is accepted and not counted
   * - swap_i
     - in
     - logic
     - pulse, exchanges the counting and the held bank, must not occur while the builder is busy
   * - rd_valid_i, rd_ready_o, rd_table_i, rd_symbol_i, rd_clear_i
     - in, out, in, in, in
     - logic, logic, jv_table_e, [7:0], logic
     - read of one count of the held bank, with rd_clear_i set the entry becomes 0 in the same transfer
   * - rd_count_valid_o, rd_count_o
     - out, out
     - logic, [23:0]
     - the count read, two cycles after its transfer

rd_ready_o is low for up to two cycles after a swap, while events accepted before it are still written into the bank that is now held. jv_huff_build drives the read port through hist_rd_valid_o, hist_rd_ready_i, hist_rd_table_o, hist_rd_symbol_o and hist_rd_clear_o and takes the counts from hist_rd_count_valid_i and hist_rd_count_i. It reads the symbols of each table in ascending symbol value, one per cycle, always with the clear flag set. A start_i in the cycle of swap_i is allowed, because the builder issues its first read two cycles later and waits for rd_ready_o.

The builder works on one table at a time in the order of jv_table_e. For each table it writes BITS to DHT indices 0 to 15 and then, for each symbol in ascending symbol value, the code table entry together with the symbol's HUFFVAL byte. The duration of a build does not depend on the counts. With rd_ready_o high throughout, done_o is high 17,055 cycles after the cycle of start_i, and each AC table takes 6,559 of them, as measured by the huff suite under ``make test``.

Link-mode ports
---------------

The link mode adds jv_intra and jv_recw and widens jv_xfm, jv_md, jv_sym, jv_pack, jv_regs and jv_huff by the ports below. jv_md streams each MB's source to jv_intra, which runs the intra chain on the shared transform, and jv_md writes the chosen reconstruction to jv_intra's line buffers and into a reconstruction slot of jv_recw.

.. list-table:: jv_xfm, link additions
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - in_row_i
     - in
     - [7:0][RESID_W-1:0]
     - signed samples from -255 to 255, level-shifted by the caller in the JPEG mode and for the fallback, residuals otherwise
   * - in_tag_i.inverse, in_tag_i.cand
     - in
     - logic, jv_cand_e
     - dequantize and inverse-transform the block as well, candidate carried to both outputs
   * - inv_valid_o, inv_row_o, inv_y_o, inv_tag_o
     - out
     - logic, [7:0][INV_W-1:0], [2:0], jv_xfm_tag_t
     - rows y = 0 to 7 of r (specification, section "Dequantization and inverse transform") in eight consecutive cycles, row 0 exactly 9 cycles after the cycle of the block's last quantized column, element x is column x, only for blocks with tag.inverse set
   * - qcol_rd_en_o, qcol_rd_table_o, qcol_rd_col_o, qcol_rd_data_i
     - 
     - logic, logic, [2:0], [7:0][Q_W-1:0]
     - quantization entries of column u in the shadowed bank from jv_regs, latency 1, element v is entry k = 8v + u, read once per column of a block with tag.inverse set, table from the tag's chroma bit

.. list-table:: jv_intra
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i, frame_begin_i
     - in
     - 
     - from jv_regs
   * - mb_valid_i, mb_ready_o
     - in, out
     - logic
     - start of an MB, ready once the previous MB's commit is written
   * - mb_x_i, mb_y_i, mb_top_i, mb_left_i
     - in
     - [MCU_W-1:0], [MCU_W-1:0], logic, logic
     - MB position, and availability of the MB above (not the first row of its slice) and to the left (column above 0)
   * - src_valid_i, src_beat_i, src_data_i
     - in
     - logic, [4:0], [127:0]
     - the MB's 24 source beats in record layout, after the MB's start, one per cycle at most
   * - res_valid_o, res_ready_i, res_row_o, res_tag_o
     - out, in, out, out
     - logic, logic, [7:0][RESID_W-1:0], jv_xfm_tag_t
     - residual rows of the intra candidate for jv_xfm, eight per block in row order, blocks Y0 to Cr, tag.cand CAND_INTRA and tag.inverse set
   * - mode_valid_o, mode_block_o, mode_o
     - out
     - logic, [1:0], jv_intra_mode_e
     - chosen mode of each luma block, before its first residual row
   * - inv_valid_i, inv_row_i, inv_y_i, inv_tag_i
     - in
     - 
     - jv_xfm's inverse rows, jv_intra takes those with tag.cand CAND_INTRA
   * - rec_valid_o, rec_row_o, rec_y_o, rec_block_o
     - out
     - logic, [7:0][PIX_W-1:0], [2:0], [2:0]
     - reconstructed rows of the intra candidate, one per inverse row
   * - done_o
     - out
     - logic
     - pulse, the last reconstructed row of the MB's intra candidate has been sent
   * - cm_valid_i, cm_beat_i, cm_data_i
     - in
     - logic, [4:0], [127:0]
     - the chosen reconstruction of the MB in record layout, 24 beats in order, for every MB that was started, one per cycle at most

jv_intra keeps the bottom luma, Cb and Cr rows of every MB column in a top line buffer of 256 words of 256 bits in jv_ram_1p, read when an MB starts and written after its commit. The source beats of the open MB are held in a jv_ram_1r1w of 24 words, and the next block's eight source rows are read from it into a row buffer while the block before is worked on. The right column of the last committed MB, the corner sample above and to the left and the edges of the open MB's reconstructed blocks are held in flops. The corner is copied from the previous MB's line-buffer word when an MB starts, because the commit of the MB to the left has already replaced that word. An MB with mb_left_i set must directly follow the MB to its left, and mb_x_i must be below 256.

A block is predicted once its source beats have arrived, the blocks it depends on are reconstructed and the previous block's residual rows have all been presented, so the residual rows of Y2 can follow those of Y1 before Y1 is reconstructed. With res_ready_i high, the first residual row of a luma block is then presented 9 cycles after the last reconstructed row that it needs has appeared on rec_*, and that of a chroma block 2 cycles after the previous block's last residual row has first been presented. mode_valid_o is high for one cycle, at least one cycle before the first residual row of its block. Each inverse row taken gives its reconstructed row on rec_* exactly two cycles later, without backpressure, and done_o is high in the cycle after the Cr block's last reconstructed row. Source beats may arrive in any order between the start and the commit, each once. Because the first block's rows are read from the source store, its prediction can start one cycle after its last source beat at the earliest. Commit beats may arrive from the cycle after done_o. mb_ready_o rises three cycles after the commit's last beat, once the line buffer has been written, and is low during reset.

.. list-table:: jv_recw
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i
     - in
     - jv_desc_t
     - buffer bases, stride and chroma offset of the open frame
   * - rs_wr_en_i, rs_wr_slot_i, rs_wr_beat_i, rs_wr_data_i
     - in
     - logic, logic, [4:0], [127:0]
     - reconstruction slot write from jv_md, beats 0 to 23 in record layout
   * - rs_free_o
     - out
     - [1:0]
     - reconstruction slots free for writing
   * - rs_commit_valid_i, rs_commit_ready_o, rs_commit_i
     - in, out, in
     - logic, logic, jv_recon_info_t
     - hand a written slot to the write master, slots in strict alternation from slot 0
   * - axi_aw*, axi_w*, axi_b*
     - 
     - 
     - the top-level write master
   * - idle_o
     - out
     - logic
     - no slot in hand and no burst without its response
   * - ev_axi_err_o
     - out
     - logic
     - pulse for each response other than OKAY
   * - lost_o
     - out
     - jv_rows_t
     - the MB row of the tile (first and last both mb_y) for each response other than OKAY that answers a burst, valid for one cycle, the cycle after the response is accepted

jv_recw keeps both slots in one jv_ram_1r1w of 48 words, slot 1 from word 24. A committed slot waits in a queue with its position and buffer while its two tile addresses are formed by shift and add over the bits of mb_y, which takes at most 12 cycles and overlaps the data of the MB before it. The luma and then the chroma burst of each MB are presented on AW in commit order whenever fewer than MAX_OUTSTANDING presented bursts are without their response. The beats of a burst are read from the slot once its address is presented, and they are offered on W without waiting for AWREADY. A slot is free again after its last data beat has been accepted, whatever its responses, and rs_commit_ready_o is high while the slot next in turn is free. Because jv_md writes only a free slot and jv_recw reads only a committed one, the slot RAM never reads and writes one word in the same cycle. A response that arrives while no burst waits for one changes no count, but it still raises ev_axi_err_o when it is not OKAY. The mb_y of every presented burst is kept in a jv_fifo of MAX_OUTSTANDING entries, written when the burst is presented and read by its response, because responses come back in the order of their bursts. A response other than OKAY that answers a burst puts that row on lost_o, and a response that answers no burst gives no row. Nothing in this path waits, so lost_o never stalls the write channels. rs_commit_ready_o and axi_bready_o are low in reset and rise at the first clock edge after it.

.. list-table:: jv_md, link additions
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - intra_mb_*, intra_src_*, intra_res_*, intra_mode_*, intra_rec_*, intra_done_i, intra_cm_*
     - 
     - 
     - the other side of jv_intra's mb_*, src_*, res_*, mode_*, rec_*, done_o and cm_* ports, each named after the jv_intra port with the prefix intra\_
   * - xfm_inv_valid_i, xfm_inv_row_i, xfm_inv_y_i, xfm_inv_tag_i
     - in
     - 
     - jv_xfm's inverse rows, jv_md takes those with tag.cand CAND_INTER
   * - rs_wr_*, rs_free_i, rs_commit_*
     - 
     - 
     - reconstruction slots of jv_recw
   * - qt_min_ok_i
     - in
     - logic
     - every entry of tables 0 and 1 of the shadowed bank is at least 2
   * - qt_dc_i
     - in
     - [1:0][Q_W-1:0]
     - entry 0 of table 0 (element 0) and of table 1 (element 1) of the shadowed bank, stable while a frame is open, for the fallback reconstruction
   * - ref_buf_o, intra_req_o
     - out
     - logic
     - STATUS.REF_BUF and STATUS.INTRA_REQ for jv_regs
   * - huff_dflt_i
     - in
     - logic
     - new_dflt_o of jv_huff, taken at the first job of each slice
   * - pk_abort_i
     - in
     - logic
     - abort_o of jv_pack, in a link frame a parity error while the frame header reads code lengths
   * - recw_lost_i, pk_lost_i
     - in
     - jv_rows_t
     - rows marked pending invalid by jv_recw and by jv_pack

In a link frame jv_md takes one job at a time. It reads the job's 72 sample beats into its candidate stores, one beat per cycle, and frees the record slot after the last one. The stores are jv_ram_1r1w macros, with one copy of the source for each of its readers, and every read is issued a cycle ahead of its use. It starts jv_intra for every MB and streams it the 24 source beats once jv_intra has taken the start. The transform input serves the intra candidate's residual rows first. Between them jv_md sends the six fallback blocks (the level-shifted source, tag.cand CAND_FALLBACK) and the six inter blocks (the residual against the record's prediction, tag.cand CAND_INTER with tag.inverse set), each block as eight consecutive rows. At most four inter or intra blocks are in the transform or in jv_md's bit counter at once, and jv_md holds intra res_ready_i low while that limit is reached.

After its decision jv_md waits until the next coefficient slot and the next reconstruction slot are free, and then writes both and sends the reconstruction to jv_intra. It writes all 48 columns of every MB, zeros for a skip MB and q(0) alone in the DC column of a fallback MB, and the 24 reconstruction beats in order, the same beats on rs_wr_* and intra_cm_*. It then offers cs_commit and rs_commit together for one cycle. Both are accepted in that cycle, because both slots were free when the writes began and nothing else commits into them, and an assertion checks that the ready inputs are high whenever a commit is offered. The next job is taken as soon as these writes have begun. A JOB_ABORT is committed as MCU_ABORT and takes a coefficient slot without writing it. The link path reads code lengths through the length lanes once, right after the verdict of an accepted link frame, and takes no job before that read is complete. It reads the side table of the current set and of the default set, and the DC tables, EOB and ZRL of the default set, 68 lengths in 17 steps.

A JOB_DROP passes jv_md without a slot read, a transform, an intra start, a bit count, a guard update or a reconstruction write. It is taken once the MB before it has been committed and is offered at once as an MCU_DROP commit with the job's position flags and mcu_y, and no coefficient slot. Drops pass at one per cycle while cs_commit_ready_i is high, and the next MB job waits until the last drop has been committed. When the last position of a slice that contains a drop passes, jv_md marks the slice's rows, from the row of its first job to the row of its last, pending invalid. The SLICE_BITS of such a slice is the sum of b over its MBs before the first drop, and 0 for a slice that is all dropped.

jv_md takes huff_dflt_i at the first job of each slice, a dropped one included, and keeps it for the slice. While it is set, every length read of the slice's MBs selects the default set (len_rd_dflt_o), the side lengths, DC lengths, EOB and ZRL of the default set are used, the guard uses F of the default set, and every jv_mcu_info_t of the slice has dflt_set set.

STATUS.INTRA_REQ is set after reset, by the MCU_ABORT commit, by pk_abort_i in a link frame and by loss reports. A slice ended by a look-up parity error does not set it, because jv_pack no longer raises abort_o for it.

Every MB job asks the reference map for its region check when it is taken (y and mv_y of the job). The answer arrives long before the decision, which also waits for it. Skip is not a candidate when the check of skip fails, and inter is not a candidate when the check of inter fails.

.. list-table:: jv_md_refmap
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - begin_i
     - in
     - logic
     - pulse at the verdict of an accepted link frame
   * - rows_i
     - in
     - [MCU_W-1:0]
     - MB rows R of the frame, from the shadowed descriptor
   * - mark_i
     - in
     - jv_rows_t [3:0]
     - rows marked pending invalid, element 0 from jv_recw, 1 from jv_pack, 2 from jv_md's own dropped slices and 3 from jv_md_loss
   * - clear_i, clear_all_i
     - in
     - jv_rows_t, logic
     - rows of the live map made invalid at once by a loss report, or every row, never with begin_i
   * - chk_valid_i, chk_y_i, chk_mv_y_i
     - in
     - logic, [MCU_W-1:0], signed [15:0]
     - region check request of an MB in row y with vertical vector mv_y, at most one per cycle
   * - chk_valid_o, chk_skip_ok_o, chk_inter_ok_o
     - out
     - logic
     - the answer to the request CHECK_LATENCY = 2 cycles earlier, in request order, both results low when chk_valid_o is low

jv_md_refmap holds the reference map and the pending rows of the specification, section "Reference map and region checks", as two registers of MAX_MB_ROWS = 136 bits. A mark sets the pending bit of every row r with first <= r <= last, compared row by row in the cycle the mark is valid. At begin_i the map takes the complement of the pending rows and the pending rows take the marks of that same cycle, so a mark that arrives with begin_i belongs to the new frame. Between two begins the map only loses rows: clear_i makes the rows first to last invalid and clear_all_i every row, at the edge that ends the cycle in which they are valid. After reset every row of the map is invalid and no row is pending, and the first accepted link frame therefore starts with every row valid.

The check is pipelined in two stages. The first stage forms the row sum y + (mv_y >> 4), an arithmetic shift, and whether the low four bits of mv_y are nonzero. The second stage clamps the top row to 0 and R - 1, adds one for the bottom row when those bits are nonzero and clamps it too, and reads the map at both rows and at y. This equals the row range of the specification, because 16 luma rows never span more than two MB rows. Inter passes when both rows are valid and skip when row y is valid. jv_md_slice ANDs both results with those of jv_md_band, which answers the column rule with the same latency, so a check is allowed only when the rows and the columns are. The map is read in the cycle after the request, so a request made in the cycle of begin_i sees the rebuilt map. The parameter ROWS sets the size of the map and may be lowered for a proof at a small frame size.

Every mark of a link frame reaches the map before the next frame starts. jv_recw marks in the cycle after a response and the frame-done gate waits for its idle flag, jv_pack marks at or before the slice's last MB leaves it, and jv_md marks a dropped slice as its last position passes, all before FRAME_DONE. jv_md asserts that no mark arrives between a frame_begin_i and its verdict.

.. list-table:: jv_md_band
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - begin_i
     - in
     - logic
     - pulse at the verdict of an accepted link frame, the same pulse as the begin_i of jv_md_refmap
   * - intra_i, width_i
     - in
     - logic, [REFRESH_W-1:0]
     - with begin_i, the frame is coded as an intra frame, and its shadowed REFRESH.COLUMNS
   * - cols_i
     - in
     - [MCU_W-1:0]
     - MB columns C of the frame, from begin_i through the frame
   * - chk_valid_i, chk_x_i, chk_mv_x_i
     - in
     - logic, [MCU_W-1:0], signed [15:0]
     - column check request of an MB in column x with horizontal vector mv_x, at most one per cycle
   * - chk_valid_o, chk_skip_ok_o, chk_inter_ok_o
     - out
     - logic
     - the answer to the request CHECK_LATENCY = 2 cycles earlier, both results low when chk_valid_o is low
   * - left_x_i
     - in
     - [MCU_W-1:0]
     - column x of an MB whose left availability is asked, every cycle
   * - left_ok_o
     - out
     - logic
     - the left rule for the left_x_i of the cycle before, low for column 0
   * - left_map_o
     - out
     - [COLS-1:0]
     - the left rule of every column (bit x for column x) as it stands after the last begin_i, stable from the cycle after begin_i until the next one, 0 for column 0 and for columns at or past cols_i
   * - band_o
     - out
     - jv_band_t
     - band flag, first column p and sequence number of the last accepted link frame

jv_md_band holds the refresh records of the specification, section "Recovery", for COLS = MAX_MB_COLS = 256 columns. R_cur differs from R_ref only in the band of the last accepted link frame, where it holds that frame's sequence number, so the unit keeps R_ref as a register of 256 records of SEQ_W = 10 bits and R_cur as one band flag per column. At begin_i every column whose flag is set takes the current sequence number in R_ref, which is the copy of R_cur, and the flags take the new band. The first frame after reset starts its band at column 0, as a frame after an intra frame does.

The column check is pipelined in two stages like the row check of jv_md_refmap, and a check made in the cycle of begin_i sees the new records. The first stage clamps x + (mv_x >> 4), and the column after it when the low four bits of mv_x are nonzero, to 0 and C - 1. The second stage reads the records and registers the results. The records are read as even and odd banks, because the two luma columns never lie in the same bank when they differ. The left rule is kept as one bit per column, updated at begin_i. A column that enters the band passes only when the column to its left enters it too. A column that stays out passes when the column to its left enters, and otherwise keeps its bit. This equals the compare of the records, because no record falls 2^9 frames behind another, and an assertion checks it against them. The bit is read in the cycle of left_x_i, so the rule must not be asked in the cycle of begin_i. Both checks and the left rule pass in a frame with W = 0. The bits of column 0 and of the columns at or past cols_i are cleared at begin_i, so left_map_o is the left map of the frame header as it stands. Every other column is set in an intra frame and in a frame with W = 0, because each of them puts every column in the band. A size change is always an intra frame, which sets every column inside the new size again.

.. list-table:: jv_md, recovery additions
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - loss_valid_i, loss_ready_o, loss_i
     - in, out, in
     - logic, logic, jv_loss_t
     - the top-level loss-report port, loss_ready_o low in reset and while the four-entry queue is full
   * - loss_busy_o
     - out
     - logic
     - a report is being taken or widened, jv_mbuf meets no frame-start condition while it is high
   * - loss_pending_o
     - out
     - logic
     - STATUS.LOSS_BUSY, a report waits in the queue or is being widened
   * - lost_hdr_o
     - out
     - logic
     - STATUS.LOST_HDR, the lost-header rule is in force
   * - resend_o
     - out
     - logic
     - set at the verdict of an accepted link frame while the lost-header rule was in force, held until the next frame_begin_i, for jv_pack's header
   * - band_o
     - out
     - jv_band_t
     - band of the last accepted link frame, for REFRESH_POS
   * - left_map_o
     - out
     - [MAX_MB_COLS-1:0]
     - left_map_o of jv_md_band, the left map of the last accepted link frame, for jv_pack's header
   * - ev_loss_err_o, ev_loss_intra_o
     - out
     - logic
     - EVENT.LOSS_ERR and EVENT.LOSS_INTRA, one cycle, in the last cycle of a report's widening

jv_md_slice holds jv_md_loss and jv_md_band beside jv_md_refmap. The loss unit's live clears and pending marks go to the map, its intra request to the frame state of jv_md_frame, and the lost-header rule into the set choice of each slice: a link slice whose first job is taken while lost_hdr_o is high uses the default set, as if huff_dflt_i were set. jv_md_frame gives the loss unit and the band, at the verdict of an accepted link frame, whether that frame is coded intra. intra_mb_left_o is high only when the MB is not in column 0 and jv_md_band's left_ok_o allows the left samples of its column. The band is asked for the column of the job that is taken, or else of the job held, so its answer one cycle later belongs to the MB that intra_mb_valid_o offers. jv_md_band's left_map_o passes unchanged through jv_md_slice and jv_md_link to jv_md's left_map_o.

.. list-table:: jv_md_loss
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - desc_i, frame_begin_i, verdict_valid_i, verdict_reject_i
     - in
     - 
     - the shadowed descriptor, the frame start and the verdict
   * - accept_intra_i
     - in
     - logic
     - with the verdict of an accepted link frame, the frame is coded intra
   * - loss_valid_i, loss_ready_o, loss_i
     - in, out, in
     - logic, logic, jv_loss_t
     - reports, loss_ready_o low in reset and while the queue is full
   * - clear_o, clear_all_o
     - out
     - jv_rows_t, logic
     - rows A, or every row, made invalid in the live map
   * - mark_o
     - out
     - jv_rows_t
     - rows B, or the slice rows of a report on the current frame, ORed into the pending rows
   * - intra_o
     - out
     - logic
     - sets the intra request
   * - lost_hdr_o, resend_o, ev_loss_err_o, ev_loss_intra_o, busy_o, pending_o
     - out
     - logic
     - as jv_md's lost_hdr_o, resend_o, ev_loss_err_o, ev_loss_intra_o, loss_busy_o and loss_pending_o

The history holds HIST_LEN = 5 jv_hist_t entries, and beside each the frame's FRAME_NUM and the reciprocal of its slice rows S, m(S) = ceil(2^15 / S), taken from a constant table when the frame enters. floor(t / S) is then (t m(S)) >> 15, which is exact for every t below 256 and S up to 136. An accepted link frame enters at its verdict, and every verdict ages the entries and the last intra frame by one, saturating at 2^15. Between a frame_begin_i and its verdict the ages lag FRAME_NUM by one frame, but no report is placed there. Reports wait in a jv_fifo of LOSS_DEPTH = 4 entries.

The unit takes one report at a time in the steps below, one step per cycle. A report is reserved in a cycle in which the queue is not empty, no report is in hand, no frame is between its frame_begin_i and its verdict (both cycles included), and the cycle does not directly follow the last cycle of another report. busy_o is high from the reserved cycle through the report's last cycle. The report is taken in the next cycle if that cycle meets the same conditions, and otherwise reserved again. Because busy_o was high in the cycle before, jv_mbuf cannot have met a frame-start condition there, so the taking cycle is never a frame-start cycle, and frame_begin_i, which follows a frame-start cycle, keeps a report from being taken in the cycle after one. The cycle left free after each report lets a waiting frame start even while reports arrive at full rate.

.. list-table:: Steps of a report
   :header-rows: 1

   * - cycle
     - step
   * - 0, reserve
     - d = FRAME_NUM - f, and for each usable entry whether its FRAME_NUM equals f
   * - 1, take
     - the report leaves the queue, the entry k that matches, the outcome flags (history empty, d >= 2^15, d above every usable age, d above the age of the last intra frame), and s S of entry k
   * - 2, rows
     - whether s S reaches past the last row, the slice rows [a, b], the outcome, and for a widening the first add through entry k - 1
   * - per entry g from k - 1 to 0: add, reciprocal, back
     - a' = max(a - v, 0) and t = min(b + v, R - 1), then q = floor(t / S), then b'' = min(S (q + 1) - 1, R - 1); the add through k - 1 is the rows step itself, and A is kept after entry 1, B after entry 0
   * - last
     - the outcome is applied at the edge that ends this cycle

A report therefore takes 4 cycles from its reserved cycle to the edge that applies it, and a slice report on entry k >= 1 that is widened takes 3 k + 3 cycles, 15 for k = 4, within WIDEN_MAX_CYCLES = 16. A report whose transfer completes at edge t with the queue empty and no report in hand is reserved in the cycle that begins at edge t, or one cycle later when that cycle is the free one. From one reservation to the next there are at most 16 cycles, so a report with q reports ahead of it and no frame between is applied by edge t + 16 (q + 1). The map, the pending rows, the intra request, the lost-header rule and the events all take the outcome at the same edge, and a region check requested in a later cycle sees it.

The lost-header rule is set at that edge and cleared at the verdict of the next accepted link frame, whose verdict also sets resend_o. The unit asserts the queue handshake, that loss_ready_o is low exactly while the queue is full, that no report is taken inside a frame's window or without a reserved cycle before it, that frame_begin_i never comes within two cycles of busy_o, that every report is applied within WIDEN_MAX_CYCLES cycles of its reserved cycle, that each quotient is floor(t / S), and that the rows A lie inside B and inside the frame.

.. list-table:: jv_regs, link additions
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - qcol_rd_*
     - 
     - 
     - column read of quantization entries for jv_xfm
   * - qt_min_ok_o
     - out
     - logic
     - every entry of tables 0 and 1 of the bank in desc_o is at least 2, valid from the cycle after frame_begin_o
   * - qt_dc_o
     - out
     - [1:0][Q_W-1:0]
     - entry 0 of tables 0 and 1 of the bank in desc_o
   * - ref_buf_i, intra_req_i
     - in
     - logic
     - status from jv_md
   * - axi_b*
     - 
     - 
     - removed, the B channel belongs to jv_recw

.. list-table:: jv_huff, link additions
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - set_id_o
     - out
     - [SET_ID_W-1:0]
     - identifier of the current set, valid from the cycle after frame_begin_i
   * - set_changed_o
     - out
     - logic
     - pulse in the cycle after a frame_begin_i that changed the current set
   * - new_dflt_o
     - out
     - logic
     - a slice that starts now uses the default set, high after reset and from the cycle after a parity_err_i, in both cases until a built set becomes current at a frame start

The current set changes only at a frame start, so after a parity error a look-up with lk_dflt_i low still reads the half that the open frame started with, and new_dflt_o moves only the slices that start afterwards to the default set.

jv_md's coefficient slot writes and jv_sym's symbol stream carry the link MB through jv_mcu_info_t (mb_type, mvd_x, mvd_y, modes, mcu_y, dflt_set). jv_pack keeps whether a link frame header has carried the current set, cleared by set_changed_o, and reads code lengths for the header through its look-up port. A header that carries them because of resend_i counts as one that carried the set. After the code lengths, or after byte 140 when it carries none, the header sends the ceil(C / 8) bytes of the left map from left_map_i, with C the mcu_cols of the shadowed descriptor, one byte per cycle, and jv_pack_link closes the packet with the CRC over them too. A byte is selected from left_map_i in the cycle it is issued and registered with the other header bytes. A parity error while the header reads the code lengths still sends the map before the CRC, as the rest of the lengths are sent. A slice header waits for the slice's first symbol, whose sym_dflt_i names the slice's set. After a failing look-up of MB data, jv_pack drops that symbol's bits and those of every later symbol of the slice, still reports their MCUs and closes the slice at its SK_ROW_END with padding, length and CRC. A slice of dropped MBs alone therefore leaves with length 0.
