Joist-VENC interface
====================

jv_venc takes MCU and macroblock records on a 128-bit AXI4-Stream input, codes them as baseline JPEG or in the link mode and sends the result as one 64-bit AXI4-Stream packet per frame header and per slice. Software controls it through APB4 registers and two quantization banks. In the link mode an AXI4 write master stores the reconstructed reference frame. A loss-report input takes the receiver's reports of lost packets, from which the link mode recovers. Everything runs on one clock. How the bitstream contents are computed is given in "Joist-VENC specification", and this manual gives what is seen at the ports and registers.

Ports
-----

Every port is synchronous to the rising edge of ``clk_i`` except ``rst_ni``. A valid/ready pair transfers in a cycle in which both are high. The block holds a valid output high with its payload stable until the transfer, and expects the same of its inputs.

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
     - asynchronous reset, active low
   * - irq_o
     - out
     - 1
     - level interrupt, high from one edge after an EVENT bit with its IRQ_EN bit set is high, for as long as such a bit stays high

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
     - byte strobes, which must all be high for a write to succeed
   * - apb_pprot_i
     - in
     - 3
     - ignored
   * - apb_prdata_o
     - out
     - 32
     - read data, valid in the cycle in which PREADY is high
   * - apb_pready_o
     - out
     - 1
     - the transfer completes in the access-phase cycle in which it is high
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
     - beat accepted when both are high, may be low for any number of cycles
   * - bs_tdata_o
     - out
     - 64
     - up to eight stream bytes, the first in bits 7:0
   * - bs_tkeep_o
     - out
     - 8
     - valid bytes, contiguous from bit 0, all ones on every beat but the last of a packet
   * - bs_tlast_o
     - out
     - 1
     - last beat of a packet, low while bs_tvalid_o is low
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
   * - axi_awvalid_o
     - out
     - 1
     - write address valid
   * - axi_awready_i
     - in
     - 1
     - write address ready
   * - axi_awid_o
     - out
     - 4
     - always 0
   * - axi_awaddr_o
     - out
     - 40
     - tile address, aligned to the burst size
   * - axi_awlen_o
     - out
     - 8
     - 15 for a luma tile, 7 for a chroma tile
   * - axi_awsize_o
     - out
     - 3
     - always 4 (16 bytes)
   * - axi_awburst_o
     - out
     - 2
     - always 1 (INCR)
   * - axi_awcache_o
     - out
     - 4
     - always 0
   * - axi_awprot_o
     - out
     - 3
     - always 0
   * - axi_wvalid_o
     - out
     - 1
     - write data valid
   * - axi_wready_i
     - in
     - 1
     - write data ready
   * - axi_wdata_o
     - out
     - 128
     - 16 reconstructed samples, the first in bits 7:0
   * - axi_wstrb_o
     - out
     - 16
     - all ones
   * - axi_wlast_o
     - out
     - 1
     - last beat of a burst
   * - axi_bvalid_i
     - in
     - 1
     - response valid
   * - axi_bready_o
     - out
     - 1
     - high once reset has ended
   * - axi_bid_i
     - in
     - 4
     - ignored
   * - axi_bresp_i
     - in
     - 2
     - a response other than OKAY sets EVENT.AXI_ERR and marks the MB row of the burst's tile invalid for the next link frame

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
     - report accepted when both are high, high once reset has ended while the report queue has room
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
     - the frame-header packet was lost

The write master is used by link frames only, as given in section "Reference writes". Loss reports are described in section "Loss reports".

Loss reports
------------

A loss report names the frame number and slice index of a slice packet that the receiver lost, or with ``loss_header_i`` high the frame number of a lost frame-header packet, whose slice index is then ignored. Every accepted report raises EVENT.LOSS and counts in CNT_LOSS at the edge that transfers it. Reports wait in a queue of four entries, and ``loss_ready_o`` is low while the queue is full. The block takes one report at a time and applies it within 16 cycles, as given in "Joist-VENC specification", section "Recovery", which also gives every outcome and its order against frame starts. The report being widened holds no queue entry. STATUS.LOSS_BUSY is 1 from the edge that transfers a report until the edge at which the last report in the queue has been applied.

Reset
-----

There is one reset domain, so no part of the block can be reset alone. While ``rst_ni`` is low, ``apb_pready_o``, ``apb_pslverr_o``, ``rec_tready_o``, ``bs_tvalid_o``, ``bs_tlast_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_bready_o``, ``loss_ready_o`` and ``irq_o`` are low. The other outputs are not specified during reset, except the constant outputs of the write master. Assertion of ``rst_ni`` takes effect at once, and a low pulse of one clock period is long enough. The deassertion passes through a two-stage synchronizer. The block then clears its histogram banks and sets every quantization entry to 1 in a sweep of 256 cycles.

Count the first rising edge of ``clk_i`` at which ``rst_ni`` is sampled high as edge 1. The first transfer on each port then completes as follows.

.. list-table:: First transfer after reset
   :header-rows: 1

   * - port
     - first transfer
   * - APB
     - edge 259, an access phase that began earlier is held with PREADY low until then
   * - record input
     - edge 259
   * - loss report
     - edge 259
   * - write response (B)
     - edge 259
   * - bitstream output
     - only once a frame produces output
   * - write address and data (AW, W)
     - only once a link frame produces reconstruction

A reset returns every register, counter and quantization entry to its reset value, makes the built-in default table set current, discards a built set not yet installed and restarts the frame number at 0. A reset in the middle of traffic abandons every frame in flight, so whatever the receiver already holds of such a frame is incomplete. The write master shares its reset with the memory it writes, as AXI4 requires, so a burst or response in flight at reset is abandoned on both sides, and the tiles it carried hold undefined data. The stream restarts with the frame-header packet of the first frame after reset.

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
     - link-mode horizontal vector, ignored in JPEG mode
   * - 95:80
     - mv_y
     - link-mode vertical vector, ignored in JPEG mode
   * - 127:96
     - reserved
     - ignored

The sample beats hold 8-bit samples, 16 to a beat, the first sample in bits 7:0. Each component plane of the MCU is sent in raster order, luma first, then Cb, then Cr. A plane 16 samples wide takes one beat per row. A plane 8 samples wide takes two rows per beat, the even row in bits 63:0 and the odd row in bits 127:64. Samples outside the picture must already be filled in by the sender, so every MCU is whole.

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

A link-mode record has one header beat and 72 sample beats, 73 beats in all: the source macroblock, the best integer-vector prediction and the co-located prediction, each as the 24 sample beats of a 4:2:0 MCU. Its header carries the vector of the prediction in mv_x and mv_y, in luma samples, as signed 16-bit values.

Y0 is the upper left 8x8 luma block of the MCU, Y1 the upper right, Y2 the lower left and Y3 the lower right. A frame's records are sent in raster order of MCUs, starting with the record at MCU (0, 0), which has sof set. A record is short when TLAST comes before its last beat, the header beat included, and overlong when TLAST is not set on its last beat. The handling of short, overlong, misplaced and surplus records is given in the specification, section "Errors".

Record acceptance
-----------------

Once reset has ended, a header beat is accepted whenever no earlier header is held. A header that cannot proceed at once is held, and ``rec_tready_o`` stays low until it proceeds. The sample beats of a record are then accepted one per cycle unless the block stalls, and the next header can follow the TLAST beat in the next cycle. A record at the next MCU position of the open frame needs one of two record slots, and a slot is freed when its samples have been read into the transform. Backpressure at the bitstream output stalls the block stage by stage back to the record input, and no record is dropped.

A frame starts in the cycle after the first cycle in which a header with sof set is accepted or held, STATUS.FRAME_OPEN and STATUS.BUILD_BUSY are both low, and no loss report is being widened (specification, section "Recovery"). That next cycle is the frame-start cycle. STATUS.FRAME_OPEN rises in it, and at its end the registers are copied into the frame's shadow and FRAME_NUM takes the frame's number. The records of the frame, the first one included, are checked against the shadow once the frame-start check of the specification, section "Rate guard", has passed, so the first sample beat is accepted only after that check. A header without sof that arrives before the first frame after reset, after the last MCU position of its frame, or after its frame was rejected or ended by a parity error, is accepted and its record discarded at once.

While the next MCU position of the open frame is the last of its slice, no beat is accepted, other than the remaining beats of a record already being discarded, until the frame-header packet has left, every earlier MCU of the frame has passed the mode decision, and at most one of them is still being turned into symbols. The whole record is held, not only its last beat, because a short record can end on any beat. This gate keeps the time from the edge that accepts the TLAST beat of a slice's last record to the slice's TLAST, with ``bs_tready_i`` high, within the target of 1,200 cycles, which ``make test`` checks in the suites top_regs and top_review.

Bitstream packets
-----------------

Every frame that is not rejected leaves as one frame-header packet followed by one packet per slice, in slice order. The concatenation of these packets is a complete baseline JPEG file. A frame ended by a parity error is the exception, and its last packet is cut short as the specification describes in section "Errors".

.. list-table:: JPEG packets
   :header-rows: 1

   * - packet
     - contents
   * - frame header
     - SOI, DQT, DHT, SOF0, DRI, SOS
   * - slice
     - for each MCU row of the slice the entropy-coded data, padding to a byte boundary, then RSTn, or EOI after the last row of the frame

The frame header is written exactly as follows, with every length big-endian as in ITU-T T.81.

.. list-table:: Frame-header segments
   :header-rows: 1

   * - segment
     - contents
   * - SOI
     - FF D8
   * - DQT
     - FF DB, length, then for each table (table 0, then table 1 unless grayscale) the byte 0x0t and its 64 entries in zigzag order, taken from the bank that the frame's shadowed CTRL.QBANK names
   * - DHT
     - FF C4, length, then luma DC (class 0, id 0), luma AC (class 1, id 0), and unless grayscale chroma DC (class 0, id 1) and chroma AC (class 1, id 1), each as its class and id byte, 16 BITS counts and HUFFVAL, from the table set current for the frame
   * - SOF0
     - FF C0, length, precision 8, SIZE.HEIGHT, SIZE.WIDTH, component count (1 or 3), then per component its id (1, 2, 3), sampling byte and quantization table
   * - DRI
     - FF DD 00 04, then the number of MCU columns as the restart interval
   * - SOS
     - FF DA, length, component count, per component its id and table byte (0x00 for luma, 0x11 for chroma), then 00 3F 00

.. list-table:: Components in SOF0
   :header-rows: 1

   * - chroma format
     - sampling bytes (Y, Cb, Cr)
     - quantization tables (Y, Cb, Cr)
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

A link frame leaves as one frame-header packet and one packet per slice, in the format of "Joist-VENC specification", section "Packets", with TKEEP, TLAST and TUSER as for JPEG packets.

The restart marker after MCU row r is RSTn with n = r mod 8, where r counts rows from 0 at the top of the frame. Padding bits are ones. Every 0xFF byte of entropy-coded data, a padded byte included, is followed by a stuffed 0x00. A slice packet ends with the marker that follows its last row.

.. list-table:: TUSER
   :header-rows: 1

   * - bits
     - field
     - description
   * - 3:0
     - kind
     - 0 JPEG frame header, 1 JPEG slice, 2 link frame header, 3 link slice
   * - 19:4
     - frame
     - frame number, the value of FRAME_NUM for this frame
   * - 28:20
     - slice
     - slice index from 0, and 0 for a header packet
   * - 31:29
     - reserved
     - 0

Reference writes
----------------

Every MB of an accepted link frame is written to the reference buffer of the frame as two bursts, its luma tile and then its chroma tile, at the addresses of "Joist-VENC specification", section "Reference frame in memory". Bursts are issued in MB coding order, and the W beats of each burst follow in the order of the addresses. The write master issues an address without waiting for earlier responses, up to four bursts whose response has not been accepted, and it may present a burst's data before, with or after its address. Every response is accepted, and a response that arrives while no burst waits for one changes nothing but EVENT.AXI_ERR when it is not OKAY. Backpressure on AW, W or B stalls the macroblock pipeline once the reconstruction buffers are full, and nothing is lost.

A link frame is done when its last packet has left and the responses of all its bursts have been accepted. EVENT.FRAME_DONE is set and STATUS.FRAME_OPEN falls two edges after the later of the two, so software and the motion-estimation stage can read the reference once EVENT.FRAME_DONE is set. The next frame starts only after that.

Registers
---------

Registers are 32 bits wide at word addresses from 0x000 to 0x7FC. Reserved bits read 0 and ignore writes. Reads have no side effects. A read returns the value that the register held in the cycle before the one in which PREADY is high.

.. list-table:: Access types
   :header-rows: 1

   * - type
     - read
     - write
   * - RO
     - value
     - completes without error and changes nothing
   * - RW
     - value
     - sets the writable bits
   * - RW1C
     - value
     - clears every bit written as 1
   * - WC
     - value
     - clears the register, whatever the data

.. list-table:: APB responses
   :header-rows: 1

   * - transfer
     - PREADY in access-phase cycle
     - PSLVERR
     - effect
   * - read of a listed register or a QT entry
     - 2
     - 0
     - returns the value
   * - write to a listed register, all strobes high
     - 2
     - 0
     - as its access type
   * - read or write with PADDR[1:0] not 0, or to an address not listed
     - 2
     - 1
     - reads 0, changes nothing
   * - write with any PSTRB bit low
     - 2
     - 1
     - changes nothing
   * - QT write with data bits 7:0 equal to 0
     - 2
     - 1
     - changes nothing
   * - QT write to the bank in use, while STATUS.FRAME_OPEN is high in the completing cycle
     - 23
     - 1
     - changes nothing
   * - any other QT write
     - 23
     - 0
     - writes the entry and its reciprocal

A QT write holds PREADY low while the block computes the entry's reciprocal, and the bank check is made in the completing cycle. The bank in use is the one named by the open frame's shadowed CTRL.QBANK, and in the frame-start cycle the one named by CTRL.QBANK. Until edge 259 after a reset every transfer is held with PREADY low.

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
     - 0x00000000
     - frame control, shadowed
   * - 0x008
     - SIZE
     - RW
     - 0x00000000
     - frame size, shadowed
   * - 0x00C
     - SLICE
     - RW
     - 0x00000000
     - slice height, shadowed
   * - 0x010
     - BUDGET
     - RW
     - 0xFFFFFFFF
     - slice budget in bits, counting every byte of a slice packet, shadowed
   * - 0x014
     - LAMBDA
     - RW
     - 0x00000000
     - link-mode rate weight, shadowed, unused in JPEG mode
   * - 0x018
     - REFRESH
     - RW
     - 0x00000000
     - link-mode refresh width, shadowed, unused in JPEG mode
   * - 0x01C
     - VRANGE
     - RW
     - 0x00000000
     - link-mode vector ranges, shadowed, unused in JPEG mode
   * - 0x020
     - STATUS
     - RO
     - 0x00000081
     - block state
   * - 0x024
     - EVENT
     - RW1C
     - 0x00000000
     - sticky event bits
   * - 0x028
     - IRQ_EN
     - RW
     - 0x00000000
     - one interrupt enable per EVENT bit
   * - 0x02C
     - FRAME_NUM
     - RO
     - 0x00000000
     - number of the frame started last
   * - 0x030
     - REF_BASE0
     - RW
     - 0x00000000
     - base of reference buffer 0, address bits 39:8, shadowed
   * - 0x034
     - REF_BASE1
     - RW
     - 0x00000000
     - base of reference buffer 1, address bits 39:8, shadowed
   * - 0x038
     - REF_STRIDE
     - RW
     - 0x00000000
     - bytes from one MB row of luma tiles to the next, shadowed
   * - 0x03C
     - REF_CHROMA
     - RW
     - 0x00000000
     - offset of the chroma plane from the buffer base in bytes, shadowed
   * - 0x040 to 0x074
     - CNT_*
     - WC
     - 0x00000000
     - one event counter per EVENT bit, at 0x040 plus 4 times the bit
   * - 0x080
     - SLICE_BITS
     - RO
     - 0x00000000
     - counted bits of the last slice that the mode decision finished, a slice ended early or emitted empty included, 0 for an empty one
   * - 0x084
     - SLICE_BYTES
     - RO
     - 0x00000000
     - bytes of the last slice packet that left the block
   * - 0x088
     - SLICE_BYTES_MAX
     - WC
     - 0x00000000
     - largest SLICE_BYTES since reset or since the last write
   * - 0x08C
     - BUILD_CYCLES
     - RO
     - 0x00000000
     - cycles taken by the last table build
   * - 0x090
     - FB_BOUND
     - RO
     - 0x00000000
     - fallback bound F in bits that the check of the frame started last used
   * - 0x094
     - REFRESH_POS
     - RO
     - 0x00000000
     - refresh band of the last accepted link frame, changed at that frame's verdict
   * - 0x400 to 0x7FC
     - QT
     - RW
     - 0x00000001
     - quantization entries

.. list-table:: Register fields
   :header-rows: 1

   * - register
     - bits
     - field
     - description
   * - CTRL
     - 0
     - MODE
     - 0 JPEG, 1 link mode
   * - CTRL
     - 2:1
     - CHROMA
     - 0 grayscale, 1 4:2:0, 2 4:2:2, 3 4:4:4
   * - CTRL
     - 3
     - ADAPT
     - count the frame's symbols for a table build, and install a built set at the frame's start
   * - CTRL
     - 4
     - QBANK
     - quantization bank of the frame
   * - SIZE
     - 12:0
     - WIDTH
     - width in luma samples, 1 to 4096
   * - SIZE
     - 28:16
     - HEIGHT
     - height in luma samples, 1 to 2176
   * - SLICE
     - 9:0
     - ROWS
     - MCU rows per slice, at least 1
   * - BUDGET
     - 31:0
     - BUDGET
     - bits per slice packet
   * - LAMBDA
     - 15:0
     - LAMBDA
     - rate weight
   * - REFRESH
     - 7:0
     - COLUMNS
     - refresh band width in MCU columns
   * - VRANGE
     - 7:0
     - HORIZONTAL
     - horizontal vector range in samples
   * - VRANGE
     - 23:16
     - VERTICAL
     - vertical vector range in samples
   * - STATUS
     - 0
     - INIT_DONE
     - the reset sweep has finished, reads 1 in every transfer that completes
   * - STATUS
     - 1
     - FRAME_OPEN
     - a frame is open, from its frame-start cycle until its verdict when it is rejected, or else until two edges after the edge that transfers its last beat, later for a frame ended by a parity error
   * - STATUS
     - 2
     - BUILD_BUSY
     - a table build is running
   * - STATUS
     - 3
     - SET_PENDING
     - a built set waits to be installed
   * - STATUS
     - 5:4
     - CUR_SET
     - current table set, 0 the built-in default, 1 half 0, 2 half 1
   * - STATUS
     - 6
     - REF_BUF
     - reference buffer written by the last accepted link frame
   * - STATUS
     - 7
     - INTRA_REQ
     - an intra frame is requested, from reset, from a link frame ended by a parity error and from the loss reports that raise EVENT.LOSS_INTRA, until a link frame is accepted and coded as an intra frame
   * - STATUS
     - 8
     - LOST_HDR
     - the lost-header rule is in force, and link slices started now use the default set
   * - STATUS
     - 9
     - LOSS_BUSY
     - a loss report waits in the queue or is being widened
   * - REFRESH_POS
     - 7:0
     - FIRST
     - first MB column p of the band
   * - REFRESH_POS
     - 8
     - BAND
     - the frame had a band of REFRESH.COLUMNS > 0 columns, being neither an intra frame nor a frame with REFRESH.COLUMNS = 0
   * - REF_STRIDE
     - 31:8
     - STRIDE
     - in units of 256 bytes, bits 7:0 read 0
   * - REF_CHROMA
     - 31:7
     - OFFSET
     - in units of 128 bytes, bits 6:0 read 0
   * - FRAME_NUM
     - 15:0
     - FRAME_NUM
     - taken at every frame start, rejected frames included, as one more than the previous frame's number and wrapping at 16 bits, 0 for the first frame after reset

Writes to CTRL, SIZE, SLICE, BUDGET, LAMBDA, REFRESH, VRANGE and the four REF_* registers take effect at the next frame start, when they are copied into the frame's shadow. A frame whose shadowed values are out of range is rejected as given in the specification, section "Frames and slices". Counters saturate at 0xFFFFFFFF. SLICE_BITS excludes stuffing, padding and markers, and is exact only for frames that are not ended by a parity error.

Quantization entries are 8 bits wide, one per word. The entry for bank b, table t and natural index k (row v, column u, k = 8v + u) is at 0x400 + 4(128b + 64t + k). A write takes the entry from bits 7:0 and ignores the rest. A read returns the entry in bits 7:0.

Events and interrupt
--------------------

.. list-table:: EVENT bits (also the order of CNT_* and IRQ_EN)
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - SHORT_REC
     - a record checked for its length ended before its last beat
   * - 1
     - LONG_REC
     - a record checked for its length did not end on its last beat
   * - 2
     - ORDER
     - a record's address was not the next MCU position of the open frame
   * - 3
     - CUT_SHORT
     - a start-of-frame record closed a frame that still had MCU positions
   * - 4
     - EXTRA_REC
     - a record was discarded because it came before the first frame after reset or after the last MCU of its frame, or because it belongs to a rejected frame, the start-of-frame record included, or to a frame after its parity error
   * - 5
     - PARITY
     - a code table look-up failed its parity check, and the frame was ended, or in the link mode the slice when the look-up was for MB data
   * - 6
     - REJECT
     - a frame was rejected at its frame-start check
   * - 7
     - FALLBACK
     - the rate guard coded an MCU as a fallback
   * - 8
     - LOSS
     - a loss report was accepted
   * - 9
     - FRAME_DONE
     - the last packet of a frame left the block, for every frame that is neither rejected nor ended by a parity error
   * - 10
     - BUILD_DONE
     - a table build finished
   * - 11
     - AXI_ERR
     - a write response other than OKAY was accepted
   * - 12
     - LOSS_ERR
     - a loss report named a frame not yet started, a JPEG or rejected frame, or a slice past its frame, while the frame history held an accepted link frame
   * - 13
     - LOSS_INTRA
     - a loss report raised the intra request

An EVENT bit and its counter change at the same edge, and the counter counts one per cycle in which the event occurs. LOSS and AXI_ERR are set at the edge that transfers the report or response. SHORT_REC and LONG_REC found at a sample beat are set one edge after the edge that accepts that beat. FRAME_DONE is set two edges after the edge that transfers the frame's last beat, or for a link frame after the later of that edge and the edge that accepts the frame's last write response, at the same edge at which STATUS.FRAME_OPEN falls. REJECT is set at the edge at which STATUS.FRAME_OPEN falls for the rejected frame, and BUILD_DONE at the edge at which STATUS.BUILD_BUSY falls. LOSS_ERR and LOSS_INTRA are set at the edge that ends the report's widening, before STATUS.LOSS_BUSY falls for the last report in the queue. The other events arise inside the block, and their timing at the ports is not specified. ``irq_o`` follows EVENT and IRQ_EN one edge later.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - an APB write to a shadowed register completes in the frame-start cycle
     - the shadow takes the value from before the write, and the write applies from the next frame
   * - a QT write completes in the cycle before the frame-start cycle
     - the frame uses the new entry
   * - a QT write to the bank in use completes in the frame-start cycle or while the frame is open
     - PSLVERR, and the entry is unchanged
   * - a QT write to the other bank completes while a frame is open
     - the entry is written and the open frame is unaffected
   * - CTRL.QBANK is written while a frame is open
     - the bank in use stays the one in the frame's shadow until the next frame start
   * - an APB write to EVENT completes in a cycle in which the block sets a bit
     - a bit that the block sets in that cycle stays set, and the other bits written as 1 clear
   * - an APB write to a counter completes in a cycle in which its event occurs
     - the counter reads 1 afterwards
   * - an APB write to SLICE_BYTES_MAX completes in the cycle in which a slice's byte count is taken
     - SLICE_BYTES_MAX takes that slice's byte count
   * - a register changes at the edge that begins the cycle in which a read of it completes
     - the read returns the value from before that change
   * - a loss report completes in the cycle in which the frame-start condition is met, in the frame-start cycle, or later before the frame's verdict
     - it is taken after the verdict, against the new frame when that is an accepted link frame, and against the history from before otherwise
   * - a loss report completes in the cycle before the one in which the frame-start condition is met, with the queue empty and no widening in progress
     - it is taken against the history from before the frame, and the frame start waits for its widening
   * - a start-of-frame record is presented while a report is being widened
     - the frame starts only after the widening has ended, at most 16 cycles later, and never waits for the queue
   * - a loss report names the current link frame
     - a slice report marks its slice's rows pending for the next link frame, and a header report raises the intra request and the lost-header rule without clearing the live map
   * - a loss report names a frame not yet started
     - EVENT.LOSS_ERR, no other effect
   * - a loss report and a parity error on a code look-up fall in the same frame
     - the marks of both are ORed into the pending rows, and each raises its own events
   * - a loss report raises the intra request in the same cycle as a frame's verdict
     - the report is taken after the verdict, so the request applies to the next accepted link frame
   * - a loss report and a write response are accepted in the same cycle
     - both events are set and counted
   * - a start-of-frame record is presented while the previous frame is still in flight
     - its header beat is accepted and held, and its sample beats wait with TREADY low until the frame has started and passed its check
   * - a start-of-frame record is presented while the open frame still has MCU positions
     - the open frame is closed as the specification describes in section "Errors", and the record then starts the next frame
   * - the record at the last MCU of a slice is presented while earlier MCUs are in the pipeline
     - the whole record waits at the slice-end gate of section "Record acceptance"
   * - a frame ends while a table build from its counts runs
     - the next frame starts only after the build has finished
   * - the bitstream output is held with TREADY low
     - records back up to the record input, and APB, loss reports and write responses are still served
   * - reset is asserted during an APB transfer
     - PREADY stays low, and the transfer completes at edge 259 or later against the reset state
