Joist-VENC interface
====================

This manual specifies what is seen at the ports and registers of jv_venc. It is written so that the block can be verified from it alone. Algorithms that decide the contents of the bitstream are in "Joist-VENC specification", sections "Transform and quantization", "Symbols", "Huffman tables", "Rate guard" and "Errors".

Ports
-----

There is one clock, ``clk_i``, and one active-low asynchronous reset, ``rst_ni``. Every other port is synchronous to the rising edge of ``clk_i``.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk_i
     - in
     - 1
     - block clock, 480 MHz
   * - rst_ni
     - in
     - 1
     - asynchronous reset, active low, deassertion synchronized inside the block
   * - irq_o
     - out
     - 1
     - level interrupt, the OR of EVENT bits whose IRQ_EN bit is set

.. list-table:: APB4 slave
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - apb_psel_i
     - in
     - 1
     - select
   * - apb_penable_i
     - in
     - 1
     - access phase
   * - apb_pwrite_i
     - in
     - 1
     - write when high
   * - apb_paddr_i
     - in
     - 12
     - byte address
   * - apb_pwdata_i
     - in
     - 32
     - write data
   * - apb_pstrb_i
     - in
     - 4
     - byte strobes, a write with any strobe low gets PSLVERR and changes nothing
   * - apb_pprot_i
     - in
     - 3
     - ignored
   * - apb_prdata_o
     - out
     - 32
     - read data, valid in the cycle with PREADY high
   * - apb_pready_o
     - out
     - 1
     - transfer completes in the access-phase cycle in which it is high
   * - apb_pslverr_o
     - out
     - 1
     - error response, valid with PREADY

.. list-table:: Record input (AXI4-Stream)
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - rec_tvalid_i
     - in
     - 1
     - beat valid
   * - rec_tready_o
     - out
     - 1
     - beat accepted when both are high
   * - rec_tdata_i
     - in
     - 128
     - header beat or 16 samples
   * - rec_tlast_i
     - in
     - 1
     - last beat of a record

.. list-table:: Bitstream output (AXI4-Stream)
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - bs_tvalid_o
     - out
     - 1
     - beat valid
   * - bs_tready_i
     - in
     - 1
     - beat accepted when both are high
   * - bs_tdata_o
     - out
     - 64
     - up to eight stream bytes, the first in bits 7:0
   * - bs_tkeep_o
     - out
     - 8
     - valid bytes, contiguous from bit 0, all ones except on the last beat of a packet
   * - bs_tlast_o
     - out
     - 1
     - last beat of a packet
   * - bs_tuser_o
     - out
     - 32
     - packet kind, frame number and slice index, constant over a packet

.. list-table:: Reference write master (AXI4, write channels only)
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - axi_awvalid_o, axi_awready_i
     - out, in
     - 1, 1
     - address handshake
   * - axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o, axi_awcache_o, axi_awprot_o
     - out
     - 4, 40, 8, 3, 2, 4, 3
     - address channel fields
   * - axi_wvalid_o, axi_wready_i
     - out, in
     - 1, 1
     - data handshake
   * - axi_wdata_o, axi_wstrb_o, axi_wlast_o
     - out
     - 128, 16, 1
     - data channel fields
   * - axi_bvalid_i, axi_bready_o
     - in, out
     - 1, 1
     - response handshake
   * - axi_bid_i, axi_bresp_i
     - in
     - 4, 2
     - response fields

In JPEG mode the reference write master is idle. ``axi_awvalid_o`` and ``axi_wvalid_o`` are held low and ``axi_bready_o`` is high once reset has ended, so a stray response is accepted and reported as EVENT.AXI_ERR when its BRESP is not OKAY. The master is used by the link mode, which this release does not contain.

.. list-table:: Loss-report input
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - loss_valid_i
     - in
     - 1
     - report valid
   * - loss_ready_o
     - out
     - 1
     - report accepted when both are high
   * - loss_frame_i
     - in
     - 16
     - frame number that the report names
   * - loss_slice_i
     - in
     - 9
     - slice index that the report names
   * - loss_header_i
     - in
     - 1
     - the frame header packet was lost

In this release a loss report is accepted in every cycle after reset has ended, counted in CNT_LOSS and flagged in EVENT.LOSS. It has no other effect, because reference invalidation belongs to the link mode.

Reset
-----

While ``rst_ni`` is low every output is at its reset value: ready and valid outputs low, ``apb_pslverr_o`` low and ``irq_o`` low. The deassertion of ``rst_ni`` passes through a two-stage synchronizer. The block then clears its histogram banks and sets both quantization table banks to 1 in a sweep of 256 cycles. Counting the first rising edge of ``clk_i`` at which ``rst_ni`` is sampled high as edge 1, the first transfer on any port completes at edge 259. Before that ``apb_pready_o``, ``rec_tready_o`` and ``loss_ready_o`` are low, so an APB transfer started earlier is held in its access phase. ``bs_tvalid_o`` stays low until a frame produces output. There is one reset domain, so no part of the block can be reset alone.

A reset in the middle of traffic abandons every frame in flight. Whatever the receiver already holds of that frame is incomplete, and the stream restarts with the frame header packet of the first frame after reset. The frame number restarts at 0.

Record format
-------------

A record carries one MCU. It is one header beat followed by sample beats, and TLAST is set on its last beat.

.. list-table:: Header beat
   :header-rows: 1

   * - bits
     - field
     - description
   * - 0
     - sof
     - first record of a frame
   * - 15:1
     - reserved
     - ignored
   * - 25:16
     - mcu_x
     - MCU column, 0 at the left
   * - 31:26
     - reserved
     - ignored
   * - 41:32
     - mcu_y
     - MCU row, 0 at the top
   * - 63:42
     - reserved
     - ignored
   * - 79:64
     - mv_x
     - link mode horizontal vector, ignored in JPEG mode
   * - 95:80
     - mv_y
     - link mode vertical vector, ignored in JPEG mode
   * - 127:96
     - reserved
     - ignored

The sample beats hold 8-bit samples, 16 to a beat, the first sample in bits 7:0. Each component plane of the MCU is sent in raster order, luma first, then Cb, then Cr. A 16-sample-wide plane takes one beat per row. An 8-sample-wide plane takes two rows per beat, the upper row in bits 63:0. Samples outside the picture must already be filled in by the sender, so every MCU is whole.

.. list-table:: MCU shapes
   :header-rows: 1

   * - chroma format
     - MCU (luma samples)
     - blocks in coding order
     - sample beats
     - record beats
   * - grayscale
     - 8 x 8
     - Y
     - 4
     - 5
   * - 4:2:0
     - 16 x 16
     - Y0 Y1 Y2 Y3 Cb Cr
     - 24
     - 25
   * - 4:2:2
     - 16 x 8
     - Y0 Y1 Cb Cr
     - 16
     - 17
   * - 4:4:4
     - 8 x 8
     - Y Cb Cr
     - 12
     - 13

Y0 is the upper left 8x8 luma block of the MCU, Y1 the upper right, Y2 the lower left and Y3 the lower right. A record is short when TLAST comes before its last beat, and overlong when TLAST is not set on its last beat. Records of a frame are sent in raster order of MCUs, starting with the record at MCU (0, 0), which has sof set. A record with sof set always starts a new frame, whatever its address. The handling of every deviation is given in the specification, section "Errors".

Bitstream packets
-----------------

Every frame that is not rejected leaves as one frame-header packet followed by one packet per slice, in slice order. The concatenation of these packets is a complete baseline JPEG file.

.. list-table:: JPEG packets
   :header-rows: 1

   * - packet
     - contents
   * - frame header
     - SOI, DQT, DHT, SOF0, DRI, SOS
   * - slice
     - for each MCU row of the slice: entropy-coded data, 1-bit padding to a byte boundary, then RSTn, or EOI after the last row of the frame

The frame header is written exactly as follows. All lengths are big-endian as in ITU-T T.81.

.. list-table:: Frame-header segments
   :header-rows: 1

   * - segment
     - contents
   * - SOI
     - FF D8
   * - DQT
     - FF DB, length, then for each table (table 0, then table 1 unless grayscale) the byte 0x0t and 64 entries in zigzag order, taken from the bank that the frame's CTRL.QBANK names
   * - DHT
     - FF C4, length, then luma DC (class 0, id 0), luma AC (class 1, id 0), and unless grayscale chroma DC (class 0, id 1) and chroma AC (class 1, id 1), each as its class and id byte, 16 BITS counts and HUFFVAL
   * - SOF0
     - FF C0, length, precision 8, height, width, component count (1 or 3), then per component its id (1, 2, 3), sampling byte and table byte
   * - DRI
     - FF DD 00 04, then the number of MCU columns as the restart interval
   * - SOS
     - FF DA, length, component count, per component its id and table byte (0x00 for luma, 0x11 for chroma), then 00 3F 00

.. list-table:: Sampling factors in SOF0 (luma, Cb, Cr)
   :header-rows: 1

   * - chroma format
     - sampling bytes
     - quantization tables
   * - grayscale
     - 0x11
     - 0
   * - 4:2:0
     - 0x22, 0x11, 0x11
     - 0, 1, 1
   * - 4:2:2
     - 0x21, 0x11, 0x11
     - 0, 1, 1
   * - 4:4:4
     - 0x11, 0x11, 0x11
     - 0, 1, 1

The restart marker after MCU row r is RSTn with n = r mod 8, where r counts rows from 0 at the top of the frame. Each 0xFF byte of entropy-coded data is followed by a stuffed 0x00. Padding bits are ones. A slice packet ends with the marker that follows its last row.

.. list-table:: TUSER
   :header-rows: 1

   * - bits
     - field
     - description
   * - 3:0
     - kind
     - 0 JPEG frame header, 1 JPEG slice, 2 and 3 reserved for the link mode
   * - 19:4
     - frame
     - frame number, the value of FRAME_NUM for this frame
   * - 28:20
     - slice
     - slice index from 0, and 0 for a header packet
   * - 31:29
     - reserved
     - 0

Registers
---------

Registers are 32 bits wide at word addresses. A transfer to an address with PADDR[1:0] not zero, or to an address not listed, completes with PSLVERR and reads 0. A write to a read-only register completes without error and changes nothing. Reserved bits read 0 and ignore writes. Every transfer other than a successful QT write has exactly one wait state, so PREADY rises in the second access-phase cycle. A read returns the value the register held one cycle before PREADY.

.. list-table:: Register map
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 0x4A560100
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] MODE (0 JPEG, 1 link), [2:1] CHROMA (0 grayscale, 1 4:2:0, 2 4:2:2, 3 4:4:4), [3] ADAPT, [4] QBANK
   * - 0x008
     - SIZE
     - RW
     - 0
     - [12:0] WIDTH, [28:16] HEIGHT, in luma samples
   * - 0x00C
     - SLICE
     - RW
     - 0
     - [9:0] MCU rows per slice
   * - 0x010
     - BUDGET
     - RW
     - 0xFFFFFFFF
     - slice budget in bits, counting every byte of a slice packet
   * - 0x014
     - LAMBDA
     - RW
     - 0
     - [15:0] link mode rate weight, shadowed and unused in JPEG mode
   * - 0x018
     - REFRESH
     - RW
     - 0
     - [7:0] link mode refresh width in MCU columns, shadowed and unused in JPEG mode
   * - 0x01C
     - VRANGE
     - RW
     - 0
     - [7:0] horizontal and [23:16] vertical vector range in samples, link mode, shadowed and unused in JPEG mode
   * - 0x020
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] FRAME_OPEN, [2] BUILD_BUSY, [3] SET_PENDING, [5:4] CUR_SET (0 default, 1 half 0, 2 half 1)
   * - 0x024
     - EVENT
     - RW1C
     - 0
     - sticky event bits, listed below
   * - 0x028
     - IRQ_EN
     - RW
     - 0
     - one enable per EVENT bit
   * - 0x02C
     - FRAME_NUM
     - RO
     - 0
     - [15:0] number of the frame started last
   * - 0x040 to 0x06C
     - CNT_*
     - RW
     - 0
     - event counters, one per EVENT bit in bit order, each at 0x040 plus 4 times the bit, saturating at 0xFFFFFFFF, cleared by any write
   * - 0x080
     - SLICE_BITS
     - RO
     - 0
     - counted entropy-coded bits of the last slice finished by the mode decision, without stuffing, padding or markers
   * - 0x084
     - SLICE_BYTES
     - RO
     - 0
     - bytes of the last slice packet that left the block
   * - 0x088
     - SLICE_BYTES_MAX
     - RW
     - 0
     - largest SLICE_BYTES since it was last written, any write clears it
   * - 0x08C
     - BUILD_CYCLES
     - RO
     - 0
     - cycles taken by the last table build
   * - 0x090
     - FB_BOUND
     - RO
     - 0
     - fallback bound F in bits of the frame started last, the larger of the current and the default set
   * - 0x400 to 0x7FC
     - QT
     - RW
     - 1
     - quantization entries, described below

.. list-table:: EVENT bits (also the order of CNT_* and IRQ_EN)
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - SHORT_REC
     - a record ended before its last beat
   * - 1
     - LONG_REC
     - a record did not end on its last beat
   * - 2
     - ORDER
     - a record's address was not the next MCU of the frame
   * - 3
     - CUT_SHORT
     - a start-of-frame record closed a frame that was missing MCUs
   * - 4
     - EXTRA_REC
     - a record arrived after the frame's last MCU, or after its frame was aborted or rejected, and was discarded
   * - 5
     - PARITY
     - a code table look-up failed its parity check
   * - 6
     - REJECT
     - a frame was rejected at frame start
   * - 7
     - FALLBACK
     - an MCU was coded as a fallback by the rate guard
   * - 8
     - LOSS
     - a loss report was accepted
   * - 9
     - FRAME_DONE
     - the last packet of a frame left the block, except for a frame ended by a parity error
   * - 10
     - BUILD_DONE
     - a table build finished
   * - 11
     - AXI_ERR
     - a write response other than OKAY was accepted

Quantization entries are 8 bits wide, one per word. The entry for bank b, table t and natural index k (row v, column u, k = 8v + u) is at 0x400 + 4(128b + 64t + k). A write of 0 completes with PSLVERR and changes nothing. A write to the bank named by the shadowed QBANK while a frame is open completes with PSLVERR and changes nothing. A successful write holds PREADY low while the block computes the entry's reciprocal, so PREADY rises in the 23rd access-phase cycle. A QT write that reaches the bank check also takes these 23 cycles before its PSLVERR. A read returns the entry in bits 7:0.

An EVENT bit is set two cycles after the cycle in which its cause occurs, and ``irq_o`` follows EVENT and IRQ_EN one cycle later.

Writes to CTRL, SIZE, SLICE, BUDGET, LAMBDA, REFRESH and VRANGE take effect at the next frame start, when they are copied into the frame's shadow. STATUS.FRAME_OPEN is high from a frame's start until its last packet has left, for an aborted frame too, or until the verdict when it is rejected. The frame number is taken at frame start and increments at every frame start, rejected frames included, wrapping at 16 bits.

Requests that meet
------------------

.. list-table:: Outcomes of simultaneous requests
   :header-rows: 1

   * - requests in the same cycle
     - outcome
   * - an APB write completes to a shadowed register in the frame-start cycle
     - the shadow takes the value from before the write, and the write applies from the next frame
   * - an APB write completes to EVENT while the block sets a bit
     - a bit that the block sets in that cycle stays set, other written ones clear
   * - an APB write clears a counter while its event occurs
     - the counter reads 1 afterwards
   * - an APB write to the QT bank that a frame is shadowing in the frame-start cycle
     - the write completes with PSLVERR, as the frame is open from that cycle
   * - a loss report is accepted in the frame-start cycle
     - it is counted, the order is free in this release because a report has no other effect
   * - a start-of-frame record is presented while the previous frame is still in flight
     - the header beat is accepted into jv_mbuf's header register (specification, section "Frames and slices") and held there, and the sample beats wait with TREADY low until the previous frame has left and its table build has finished
