Joist-VENC specification
========================

Joist-VENC is the back end of a low-delay video encoder. It takes MCU records from a motion-estimation stage and produces a sliced bitstream on one 480 MHz clock. A register selects, per frame, ITU-T T.81 baseline JPEG or the link mode, a predictive 4:2:0 format of the block's own that this specification defines in section "Link mode". Every frame is coded in slices of whole MCU rows, every slice leaves as one AXI4-Stream packet, and no slice exceeds its bit budget. The ports and registers are specified in "Joist-VENC interface", and the ports between units in "Joist-VENC unit interfaces".

Units and pipeline
------------------

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - jv_regs
     - APB4 registers, frame descriptor shadowed at frame start, quantization banks with their reciprocals, status, counters, interrupts, reset sweep
   * - jv_mbuf
     - record intake, header and length checks, two record slots, frame start, slice-end gate, one job per MCU position
   * - jv_md
     - MCU controller, frame-start check and fallback bound, exact bit counter, rate guard, coefficient slot writes
   * - jv_xfm
     - forward DCT at one row per cycle and the reciprocal-multiply quantizer
   * - jv_sym
     - two coefficient slots, zigzag scan, DC differences, run/size symbols, histogram events
   * - jv_huff
     - default table set, double-buffered code table with parity, length lanes, DHT contents, histograms and the code builder
   * - jv_pack
     - frame-header packet, bit packer with 0xFF stuffing, markers, 64-bit output with TKEEP, TLAST and TUSER

The MCU path is a chain of decoupled stages. jv_mbuf stores a record in a free slot and issues a job. jv_md reads the slot, feeds jv_xfm one 8-sample row per cycle, counts the exact bits of the quantized MCU from the current code lengths, runs the rate guard, and writes the coefficients into one of two coefficient slots. jv_sym scans a slot in zigzag order and emits one symbol per cycle with a histogram event. jv_pack looks each symbol up in jv_huff, packs and stuffs it, and drives the output. Backpressure at the output stalls each stage in turn back to the record input, and nothing is dropped.

Frames and slices
-----------------

jv_mbuf accepts records and starts frames as given in "Joist-VENC interface", section "Record acceptance". It holds a start-of-frame header until the previous frame has left the block and jv_huff is not building, and it signals the start to jv_regs, which copies the registers into the frame's shadow at the end of the frame-start cycle. jv_md then checks the frame (section "Rate guard"). Records are checked only against the shadow once that check has passed, so no record of a frame is checked against the descriptor of another frame. A frame that passes produces its frame-header packet while its records flow in.

The MCU of a frame is 8x8 luma samples for grayscale and 4:4:4, 16x8 for 4:2:2 and 16x16 for 4:2:0. The frame has ceil(WIDTH / MCU width) MCU columns and ceil(HEIGHT / MCU height) MCU rows. A slice is SLICE.ROWS MCU rows, and the last slice of a frame holds the rows that remain. The restart interval is one MCU row, so a restart marker follows every row but the last, and the DC predictors of all components are reset to 0 at the start of every row.

A JPEG frame is rejected at frame start when WIDTH or HEIGHT is 0 or above 4096 or 2176, when SLICE.ROWS is 0, or when the budget check in section "Rate guard" fails. A link frame is rejected as given in section "Link mode", subsection "Frame-start check". A rejected frame raises EVENT.REJECT, emits nothing, and its records are accepted and discarded with EVENT.EXTRA_REC until the next start-of-frame record.

Transform and quantization
--------------------------

The forward DCT is separable and computed in integers exactly as below, so that the model is bit-exact. Samples p are level-shifted to s = p - 128. The constants are

  K(u, x) = 2^17 for u = 0, and K(u, x) = R(2^17 sqrt(2) cos((2x + 1) u pi / 16)) for u = 1 to 7,

where R rounds to the nearest integer, halves away from zero. They fit 19-bit signed values, and K(4, x) is exactly plus or minus 2^17.

The row pass turns row y of the block into

  A(y, u) = (sum over x of s(y, x) K(u, x) + 2^8) >> 9,

with an arithmetic shift, a 20-bit signed result with 8 fractional bits. The column pass gives, for column u,

  F(u, v) = (sum over y of A(y, u) K(v, y) + 2^19) >> 20,

again arithmetic, a 20-bit signed value with 8 fractional bits. F / 256 is the T.81 DCT coefficient of row v and column u (natural index k = 8v + u). F(0, 0) is exactly 32 times the sum of the 64 level-shifted samples, that is the block sum over 8 in 8-fractional-bit form, because K(0, x) = 2^17 and no rounding step discards a bit of it. The sums are exact integers, so any order of addition and any butterfly factorization that computes the same products gives the same result.

The quantizer uses the reciprocal of each entry Q (1 to 255),

  RCP(Q) = floor((2^20 + floor(Q / 2)) / Q),

computed when the entry is written, by a restoring divider in jv_regs (21 bits, no divide operator). The quantized coefficient is

  q = sign(F) ((\|F\| RCP(Q) + 2^27) >> 28),

with sign(0) = +1. q fits 12 bits, and \|q\| is at most 1024 for DC and 1023 for AC.

With these widths q equals the rounded double-precision quotient except where that quotient lies within 1/64 of a rounding boundary. The model's tests under ``make test`` find the error of F / 256 against SciPy's double-precision DCT below 0.012 on extreme and random blocks, and the xfm suite checks the same agreement for the RTL.

Symbols
-------

jv_sym scans each block of a coefficient slot in the zigzag order of T.81. The DC difference d = q(0) - P is coded as its category c (the bit length of \|d\|, 0 for d = 0) in the DC table of the component, followed by c extra bits that hold d when d is positive and d + 2^c - 1 otherwise. P is the predictor of the component (Y, Cb or Cr), 0 at the start of every MCU row, and then the q(0) of the previous block of that component. The AC coefficients 1 to 63 are coded as run/size symbols (run of zeros in the upper four bits, size in the lower four) with the same extra-bit rule. A run of 16 or more zeros before a nonzero coefficient emits ZRL (0xF0) for each 16. When the last nonzero coefficient is not at position 63, EOB (0x00) follows it. Luma blocks use tables 0 (DC) and 1 (AC), chroma blocks tables 2 and 3.

An MCU is coded in one of three ways. A coded MCU uses all its coefficients. A fallback MCU keeps each block's q(0) and codes its DC difference as above, then EOB, as if every AC coefficient were 0. A fill MCU codes every block with DC category 0 and EOB and leaves the predictors unchanged, so the decoder repeats the predicted DC.

After the last MCU of a row the packer pads the open byte with one bits, then writes RSTn, or EOI after the last row of the frame.

Huffman tables
--------------

Five tables are kept: luma DC, luma AC, chroma DC, chroma AC and the link mode's side table. Their alphabets are the DC categories 0 to 11, the 162 AC run/size values (EOB, ZRL, and run 0 to 15 with size 1 to 10), and 64 side symbols 0 to 63.

The built-in default set is the set of example tables of T.81 Annex K (tables K.3 to K.6). Its side table codes symbol s as the 7-bit value s. The default set is current after reset.

A frame whose shadowed CTRL.ADAPT is set counts its symbols into one histogram bank, one count per symbol of each table, saturating at 2^24 - 1. A frame with ADAPT clear is not counted, so the counts of a build always come from exactly one frame. At the end of a frame whose shadowed CTRL.ADAPT is set, jv_huff swaps the banks and builds all five tables from the finished bank, and the next frame does not start until the build is over. A rejected frame counts nothing and starts no build. The build works per table as follows.

1. Every symbol of the alphabet gets the weight of its count plus one, and a pseudo-symbol of weight 0 is added.
2. The n leaves (alphabet plus pseudo-symbol) are sorted by ascending weight. Leaves of equal weight are in ascending symbol value, and the pseudo-symbol comes first.
3. Package-merge with a limit of 16 bits runs over 16 lists. List 16 is the sorted leaves. For l from 15 down to 1, the packages of list l are the sums of items 2i and 2i + 1 of list l + 1, for every whole pair. List l is the leaves and those packages merged by ascending weight, where a leaf comes before a package of equal weight.
4. The first 2n - 2 items of list 1 are selected. Walking down the lists, the selected packages of list l select the first twice as many items of list l + 1. With c(l) the number of leaves among the selected items of list l, the leaf at sorted position i gets the length equal to the number of lists l with i < c(l).
5. BITS(k) is the number of alphabet symbols of length k, which leaves the pseudo-symbol out. HUFFVAL lists the alphabet symbols by ascending length, and by ascending symbol value within a length.
6. Codes are assigned canonically. With N(k) = BITS(k), C(1) = 0 and C(k) = (C(k - 1) + N(k - 1)) << 1. The base of length k is the running count of symbols with shorter codes minus C(k), and the symbol at canonical position p with length k gets the code p minus that base.

The pseudo-symbol has the largest length and would take the last code of that length, so the all-ones codeword of every table stays unused, as T.81 requires. For BITS counts 0, 2, 1, 3, 3, 2 for lengths 1 to 6 the first codes C(1) to C(6) are 0, 0, 4, 10, 26 and 58.

The back half is the half that is not current. While the default set is current, it is the half that the previous build did not write, which makes it half 0 for the first build after reset. The built set is written into the back half of the double-buffered code table, each entry with an even parity bit over code and length, and into the back half of the DHT store. It becomes current at the next frame start at which the shadowed CTRL.ADAPT is set, and any later build waits for that. While ADAPT is clear the current set does not change and no build runs. A rejected frame selects its set at frame start like any other frame, so a pending set is installed when its ADAPT is set. The frame-header packet carries the set that is current for the frame, and every symbol of the frame is coded with it.

A look-up whose stored parity does not match raises EVENT.PARITY. From the next frame start, in either mode, the default set is current and a built set not yet installed is discarded, until a set built after that frame start replaces it. The default set is held in a constant table and cannot fail parity.

Rate guard
----------

Every slice has the budget BUDGET in bits, counting every byte of its packet. The guard reserves for each MCU row of the slice the worst case of its end: 7 padding bits, a stuffed byte that the padding can complete, and the 16-bit marker, 31 bits in all. With R the number of rows of the slice,

  B = BUDGET - 31 R.

The fallback bound F of a table set is the largest cost of one fallback MCU. For each block take the largest len_DC(c) + c over the categories c = 0 to 11 of the block's DC table, and add len_AC(EOB) of its AC table. With b the sum of these over the MCU's blocks,

  F = b + 8 ceil(b / 8),

which adds one stuffed byte for each byte that the MCU's bits can complete. At every frame start jv_md computes F for the current set and for the default set from the length lanes. The frame is rejected when BUDGET is below 31 R_max + N_max max(F_current, F_default), with R_max = min(SLICE.ROWS, MCU rows) and N_max = R_max times the MCU columns. FB_BOUND reports the larger F.

The packer keeps D, the data bits of the open slice. D counts the Huffman codes and extra bits of every symbol, plus 8 for every completed data byte that the packer stuffed. Padding, the stuffing of a byte completed by padding, and markers are not in D. Before MCU j of the slice (from 0), with n the MCUs left in the slice including j, the guard takes the committed bound

  U = D(j - 2) + a(j - 1),

where D(j - 2) is D once MCU j - 2 is packed (0 for j < 2) and a(j - 1) is the allowance of MCU j - 1 (0 for j = 0). The allowance of an MCU of e counted bits is e + 8 ceil(e / 8). jv_md waits, if needed, until the packer has reported MCU j - 2, which makes the decision independent of timing. Then

* if B - U < n F, the MCU is a fallback (forced),
* otherwise it is coded when U + a + (n - 1) F <= B, with a the allowance of the coded MCU, and is a fallback otherwise.

F is that of the frame's set. A fill MCU is coded as such whatever the guard says, and its allowance enters U like any other. A guard fallback raises EVENT.FALLBACK. SLICE_BITS reports the sum of the counted bits e of a slice's MCUs.

Errors
------

jv_mbuf knows the next MCU position P of the open frame. A record whose address equals P is stored, and a job for P is issued. A short record (TLAST before its last beat) or an overlong one (no TLAST on its last beat, excess beats consumed up to TLAST) raises SHORT_REC or LONG_REC and becomes a fill MCU. A record whose address lies ahead of P in raster order inside the frame raises ORDER, fill MCUs are issued for the positions it skipped, and the record is then taken at its own address. A record behind P or outside the frame raises ORDER and is discarded. A record discarded with ORDER raises no other event, whatever its length, and a record taken at its own address after a gap is checked for its length as one at P. A record without sof that arrives while no frame is running, because it follows the frame's last position, precedes the first frame after reset or belongs to a rejected or aborted frame, is discarded with EXTRA_REC.

A start-of-frame record always closes the open frame. If positions remain, jv_mbuf raises CUT_SHORT and issues fill MCUs for them, so every restart interval stays exact and the frame ends with EOI. The record then waits as the start of the next frame.

When a code look-up fails parity, jv_pack drops that symbol and every later symbol of the frame, pads the open byte (stuffing it when the padding makes it 0xFF), writes EOI and ends the packet. No FRAME_DONE is raised for such a frame. How many of the frame's MCUs were coded before the failing look-up depends on the timing of the pipeline, so SLICE_BITS and the counts of later record events of an aborted frame are not specified exactly. jv_mbuf issues a JOB_ABORT in place of the frame's remaining jobs, unless its last job has already been issued, and discards the rest of the frame's records with EXTRA_REC. The frame has ended once the abort has passed through jv_md and jv_sym.

No error stops the block. Every slice or frame that ends early is closed with padding and a marker, so the stream stays well formed.

Latency
-------

jv_mbuf forms the slice-end gate of "Joist-VENC interface", section "Record acceptance", from hdr_done_i, md_idle_i, sym_le1_i and an empty job queue. Behind the gate the slice's last MCU waits behind at most one MCU of symbols, which keeps its TLAST within the 1,200-cycle target given there.

Link mode
---------

The link mode codes 4:2:0 frames predictively for a receiver that keeps its own copy of the reference frame. Its unit is the macroblock (MB) of 16x16 luma samples and two 8x8 chroma blocks, in the block order Y0, Y1, Y2, Y3, Cb, Cr of the JPEG 4:2:0 MCU. The frame has ceil(WIDTH / 16) MB columns and ceil(HEIGHT / 16) MB rows, and a slice is SLICE.ROWS MB rows. The reference is the reconstruction of the previous coded link frame, which the block writes to memory through the reference write master. Encoder and decoder form every prediction and every reconstruction with the integer arithmetic below, so a decoder that receives every packet holds exactly the encoder's reconstruction.

Rules across frames
~~~~~~~~~~~~~~~~~~~

* An intra frame is requested after reset, after a link frame whose frame-header packet was ended by a parity error, and by the loss reports of section "Recovery". The request clears only when a link frame has been accepted and coded as an intra frame. A link frame whose WIDTH or HEIGHT differs from those of the last accepted link frame is coded as an intra frame as well. In an intra frame every MB is coded as intra or fallback.
* Rejection is decided first at a link frame start. Pending invalid rows and the intra request are cleared, and the reference buffer, the frame history and the refresh records change, only for an accepted frame. A rejected link frame neither becomes the last accepted size nor raises the request.
* JPEG frames between link frames leave the reference, the reference buffer, the intra request, the frame history, the refresh band and the lost-header rule unchanged.

Frame-start check
~~~~~~~~~~~~~~~~~

A link frame is rejected when CHROMA is not 4:2:0, when any entry of table 0 or table 1 of its quantization bank is below 2, for the size and slice reasons of section "Frames and slices", or when the budget check below fails. The entry limit keeps every residual coefficient inside the DC categories 0 to 11 and the AC sizes 1 to 10 of the JPEG alphabets.

The fallback bound F of a table set is the exact cost of the most expensive fallback MB. With len_T(s) the code length of symbol s in table T,

  F = len_4(3) + sum over the six blocks of ( max over c = 0 to 11 of (len_DC(c) + c) + len_AC(EOB) ),

where the luma blocks use tables 0 and 1 and the chroma blocks tables 2 and 3. A slice packet adds 128 bits of header and trailer and at most 7 padding bits to its MB data. With R_max = min(SLICE.ROWS, MB rows) and N_max = R_max times the MB columns, the frame is rejected when

  BUDGET < 135 + N_max max(F_current, F_default).

FB_BOUND reports the larger F.

Record and prediction
~~~~~~~~~~~~~~~~~~~~~

A link record carries the source MB, the best integer-vector prediction with its vector (mv_x, mv_y) in luma samples, and the co-located prediction, in that order, each as 24 beats in the layout of the 4:2:0 MCU ("Joist-VENC interface", section "Record format"). The block takes both predictions as given. For the stream to decode without drift, the sender must form them from the reference exactly as a decoder does:

* Luma sample (i, j) of the MB at column x and row y, 0 <= i, j < 16, is the reference sample at column clamp(16x + i + mv_x, 0, 16 MB columns - 1) and row clamp(16y + j + mv_y, 0, 16 MB rows - 1).
* Chroma sample (i, j), 0 <= i, j < 8, of each chroma plane is the reference sample at column clamp(8x + i + (mv_x >> 1), 0, 8 MB columns - 1) and row clamp(8y + j + (mv_y >> 1), 0, 8 MB rows - 1), with an arithmetic shift.
* The co-located prediction is the same with a zero vector.

The reference covers whole MBs, so samples beyond WIDTH and HEIGHT are reconstructed samples like any other.

Macroblock types
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - type
     - value
     - prediction
     - residual
   * - skip
     - 0
     - co-located prediction
     - none
   * - inter
     - 1
     - the record's prediction
     - six blocks
   * - intra
     - 2
     - per luma block one of four predictors, chroma DC, from the reconstruction of the current frame
     - six blocks
   * - fallback
     - 3
     - 128 in every sample
     - six blocks, DC only

The reconstruction of a sample is clip(P + r, 0, 255), with P the prediction and r the inverse transform of the block's dequantized coefficients. A skip MB is its co-located prediction. A fallback MB codes the quantized DC of each block of the source level-shifted by 128, as in the JPEG mode, with every AC coefficient 0, so it references nothing.

Residual coding
~~~~~~~~~~~~~~~

The residual of a block is the source minus the prediction, 9-bit signed samples from -255 to 255. It is transformed and quantized exactly as the level-shifted samples of the JPEG mode (section "Transform and quantization"), with table 0 of the frame's bank for luma and table 1 for chroma. The widths given there hold for residuals too.

The quantized block is coded in the zigzag order of T.81 as in the JPEG mode, with one difference: the DC coefficient q(0) itself is coded, as its category c and c extra bits in the DC table of the block, rather than a difference. The AC coefficients follow with run/size symbols, ZRL and EOB exactly as in section "Symbols". Luma blocks use tables 0 and 1, chroma blocks tables 2 and 3. A fallback block codes q(0) and then EOB.

Dequantization and inverse transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With Q(k) the quantization entry of natural index k, the dequantized coefficient is G(k) = q(k) Q(k). In the link mode the residual is within 255 in magnitude and Q(k) is at least 2, so the magnitude of G(k) is at most 2,295 and G(k) fits 13 signed bits. The inverse transform uses the constants K(u, x) of the forward transform. Its first pass takes the columns u in the order the forward transform produces them,

  H(u, y) = (sum over v of G(8v + u) K(v, y) + 2^12) >> 13,

a 20-bit signed value, and its second pass gives the residual of row y,

  r(y, x) = (sum over u of H(u, y) K(u, x) + 2^23) >> 24,

a 17-bit signed value, both with arithmetic shifts. A block whose only nonzero coefficient is G(0) gives r = (G(0) + 4) >> 3 in every sample.

Intra prediction
~~~~~~~~~~~~~~~~

Each luma block is predicted from reconstructed samples of the current frame: the row T(0..7) above it, the column L(0..7) to its left, and the corner C above and to the left. For Y0 they come from the MB above, the MB to the left and the MB above-left, for Y1 from the MB above and from Y0, for Y2 from Y0 and the MB to the left, for Y3 from Y1, Y2 and Y0. The samples above are available unless they lie in the MB above and the MB is in the first MB row of its slice. The samples to the left are available unless they lie in the MB to the left and the MB is in column 0 or the left map of the frame header marks its column as one without left samples (section "Recovery", subsection "Refresh band"). C is available when both are.

.. list-table::
   :header-rows: 1

   * - mode
     - value
     - P(y, x)
     - needs
   * - DC
     - 0
     - (sum T + sum L + 8) >> 4 with both, (sum + 4) >> 3 with one, 128 with none
     - nothing
   * - horizontal
     - 1
     - L(y)
     - left
   * - vertical
     - 2
     - T(x)
     - above
   * - gradient
     - 3
     - clip(L(y) + T(x) - C, 0, 255)
     - above and left

The mode of a luma block is the available mode with the smallest sum of absolute differences between the source block and its prediction, and of equal sums the one with the smaller value. Each luma block is reconstructed before the next one is predicted. Each chroma block uses the DC mode on its own plane, with the 8 samples above and the 8 to the left under the same availability rule, and codes no mode.

Decision and cost
~~~~~~~~~~~~~~~~~

The candidates are skip, inter, intra and fallback. Skip and inter are not candidates in an intra frame or when their region check fails (section "Reference map and region checks"), and inter is not a candidate when abs(mv_x) exceeds VRANGE.HORIZONTAL or abs(mv_y) exceeds VRANGE.VERTICAL. Each candidate has the exact bit count b of its MB syntax (section "Macroblock syntax") from the code lengths of the slice's table set, with the vector difference taken against the decision of the previous MB, and the sum of squared differences D between the source and the candidate's reconstruction over the 384 samples of the MB. Its cost is

  J = 16 D + LAMBDA b,

an unsigned 32-bit value, because D is below 2^25, b is below 2^14 and LAMBDA is 16 bits wide. LAMBDA is in units of 1/16 of a squared sample per bit.

The guard of section "Rate guard" applies with exact figures. For a link slice B = BUDGET - 135, U is the sum of b over the slice's MBs already decided, n is the number of MBs left in the slice including this one, and F is that of the slice's set. If B - U < n F the MB is a fallback. Otherwise a candidate is allowed when U + b + (n - 1) F <= B, which the fallback always is. The MB takes the allowed candidate with the smallest J, and of equal costs the one with the smaller type value. EVENT.FALLBACK is raised for every fallback MB whose intra candidate the guard did not allow. Because the frame-start check admits B >= n F for the first MB and every later decision keeps B - U >= (n - 1) F, the forced case does not arise in an accepted frame, and a budget at the limit leaves only candidates of at most F bits. SLICE_BITS reports the sum of b over the slice's coded MBs.

Macroblock syntax
~~~~~~~~~~~~~~~~~

Side information is coded with table 4, whose symbols are given below. Every code is written most significant bit first, and every extra-bit field holds v for v >= 0 and v + 2^c - 1 for v < 0, in c bits, where c is the bit length of abs(v).

.. list-table::
   :header-rows: 1

   * - side symbol
     - meaning
   * - 0 to 3
     - MB type
   * - 4 to 7
     - intra luma mode 0 to 3
   * - 8 to 17
     - vector difference category 0 to 9, followed by its extra bits

.. list-table::
   :header-rows: 1

   * - type
     - syntax
   * - skip
     - type
   * - inter
     - type, horizontal vector difference, vertical vector difference, six blocks
   * - intra
     - type, modes of Y0 to Y3, six blocks
   * - fallback
     - type, six blocks of q(0) and EOB

The vector predictor is the vector of the previous MB of the same MB row if that MB is an inter MB, and (0, 0) otherwise. The vector difference is the vector minus the predictor, each component from -510 to 510.

Packets
~~~~~~~

Every accepted link frame leaves as one frame-header packet followed by one packet per slice. Multi-byte fields are big-endian. The CRC is CRC-32 with the reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF and final complement (as in ISO/IEC 3309 and zlib), over every earlier byte of the packet, sent as a 32-bit big-endian value.

.. list-table:: Frame-header packet
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 2
     - 0x4A 0x56 0x00
   * - 3 to 4
     - frame number, the value of FRAME_NUM for the frame
   * - 5 to 8
     - WIDTH, then HEIGHT, 16 bits each
   * - 9 to 10
     - SLICE.ROWS
   * - 11 to 138
     - tables 0 and 1 of the frame's quantization bank, 64 entries each in zigzag order
   * - 139
     - table-set identifier
   * - 140
     - 1 when code lengths follow, 0 otherwise
   * - 141 to 552
     - only when byte 140 is 1, the code length of every symbol, one byte each: table 0 by category 0 to 11, table 1 by ascending symbol value over its 162 symbols, table 2, table 3, then table 4 by symbol 0 to 63
   * - next ceil(C / 8)
     - the left map of the frame, with C the MB columns: bit 7 - (x mod 8) of the map's byte floor(x / 8) is 1 when the left and corner samples of MB column x that lie in the MB to the left are available (section "Recovery", subsection "Refresh band"), and 0 for column 0 and for the bits past column C - 1
   * - last 4
     - CRC

.. list-table:: Slice packet
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 2
     - 0x4A 0x56 0x01
   * - 3 to 4
     - frame number
   * - 5 to 6
     - slice index from 0
   * - 7
     - table-set identifier
   * - 8 onwards
     - the slice's MBs in raster order, padded with one bits to a byte boundary
   * - last 8
     - the number of bytes from byte 8 up to the length field, the padded last byte included, as a 32-bit value, then the CRC

The length and the CRC close the packet rather than open it, because the packet is sent while it is coded and is never held whole in the block. There is no byte stuffing and no marker inside a link packet.

The table-set identifier is 0 for the built-in default set. Each built set that becomes current takes the next value from 1 to 255, wrapping from 255 to 1, counted from reset over frames of either mode, and the count continues after a parity error has made the default set current. A frame header carries the code lengths when no link frame header has carried a set since reset, or when the current set has changed since the last link frame header that carried one. A decoder rebuilds the codes from the lengths as in steps 5 and 6 of section "Huffman tables".

Reference frame in memory
~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps two reference buffers. Each accepted link frame writes its reconstruction into the buffer that the previous accepted link frame did not write, starting with buffer 0 after reset, so a frame never overwrites the reference that its records were predicted from. STATUS.REF_BUF names the buffer written by the last accepted link frame.

Each buffer holds MB tiles in two planes, laid out as below, with base the buffer's REF_BASE value times 256, S the value of REF_STRIDE and O that of REF_CHROMA.

.. list-table::
   :header-rows: 1

   * - plane
     - tile of MB (x, y)
     - contents
   * - luma
     - base + y S + 256 x
     - 16 rows of 16 samples, row j at offset 16 j
   * - chroma
     - base + O + y S / 2 + 128 x
     - Cb as 8 rows of 8 samples, row j at offset 8 j, then Cr at offset 64 in the same way

A tile is one burst: 16 beats of 16 bytes for luma and 8 beats for chroma, with every byte strobe set, so a tile holds exactly the sample beats of a record. S must be a multiple of 256 of at least 256 times the MB columns, and O must leave the planes apart. The write order, outstanding-write limit and error responses of the write master are given in "Joist-VENC interface", section "Reference writes".

Reference map and region checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference map holds one validity bit for each MB row of the reference, up to 136 rows. While a link frame is coded, the rows of its reconstruction that the reference buffer may not hold, or that a receiver may not hold, are collected as pending invalid rows. At the start of each accepted link frame the map is rebuilt, a row being valid when it is not pending, and the pending rows are then cleared. JPEG frames and rejected link frames change neither the map nor the pending rows. A link frame ends only after its last packet has left and its last write response has been accepted, so every mark of a frame is pending before the next frame starts.

.. list-table::
   :header-rows: 1

   * - cause
     - rows marked pending
   * - a write response other than OKAY to a burst of the frame
     - the MB row of the tile that the burst writes
   * - a slice that ended early or was emitted empty (section "Errors in the link mode")
     - every row of the slice
   * - a slice ended by a parity error
     - every row of the slice

The region check of an MB in row y whose vector is (mv_x, mv_y) tests the rows from

  floor(clamp(16y + mv_y, 0, 16 R - 1) / 16) to floor(clamp(16y + 15 + mv_y, 0, 16 R - 1) / 16),

with R the number of MB rows, which are the rows that the luma prediction reads. The chroma prediction reads no row outside them. The check of inter passes when all these rows are valid in the map and the column rule of section "Recovery", subsection "Refresh band", allows the columns that the vector reads, and the check of skip when row y is valid and the column rule allows column x. A vector past the top or bottom edge of the frame therefore tests row 0 or row R - 1, and one past a side edge tests the edge column. Loss reports clear rows of the map while a frame is coded (section "Recovery"), and such a row stays invalid until the next rebuild.

Errors in the link mode
~~~~~~~~~~~~~~~~~~~~~~~

Record errors raise the events of section "Errors" and end slices, so the link mode has no fill MBs. jv_mbuf is at the next MB position P of the open slice. Once the frame's last position has passed, whether coded or dropped, a record is discarded with EXTRA_REC as in section "Errors", and the table below no longer applies.

.. list-table::
   :header-rows: 1

   * - record
     - outcome
   * - short or overlong, at P
     - SHORT_REC or LONG_REC, the open slice ends after the MB before P, the record is discarded with its excess beats up to TLAST
   * - ahead of P inside the frame
     - ORDER, the open slice ends after the MB before P, and every slice after it and before the record's slice is emitted empty. When the record's position is the first MB of its slice, the record is taken there. Otherwise the record is discarded, and its slice is emitted empty too unless it is the open slice.
   * - behind P, at or after the position at which a slice of the frame last ended early
     - discarded without an event, as one of the rest of that slice's records
   * - any other record behind P, or outside the frame
     - ORDER, discarded
   * - a start-of-frame record while positions remain
     - CUT_SHORT, the open slice ends after the last MB taken, and the slices after it are emitted empty. The record then waits as the start of the next frame.

A slice that ends early leaves as a slice packet with the MBs coded before its end, its padding, its length and its CRC. A slice emitted empty is a slice packet without MB data, whose length is 0. The positions of a slice after its end are neither coded nor written to the reference buffer, they add nothing to SLICE_BITS, and every row of the slice is marked pending invalid. Each later slice starts at its first MB with its own guard state, as in an undisturbed frame.

When a code look-up for an MB of a slice fails parity, jv_pack drops that symbol and every later symbol of the slice, pads the open byte, and closes the slice packet with its length and CRC. The slice's remaining MBs are still decided and written to the reference buffer, and every row of the slice is marked pending invalid. jv_huff makes the default set current. Each slice keeps the set that was current when jv_md decided its first MB, so the first slice after the failing one that uses the default set, named by identifier 0 in its header, is one whose first MB was decided after the failure, and which one that is depends on the timing of the pipeline. Every slice after it in the frame uses the default set too. The frame continues, and it ends with EVENT.FRAME_DONE as any other frame.

A parity error while the frame header reads the code lengths completes the header packet with every length byte, the failing one included, and the left map, followed by a CRC over the bytes sent. The frame then ends with no slice packet, as a JPEG frame ends on a parity error (section "Errors"), the reference buffer that it was writing is incomplete, and the next link frame is coded as an intra frame.

A write response other than OKAY raises EVENT.AXI_ERR and marks the row of its burst's tile pending invalid. A response that arrives while no burst waits for one only raises EVENT.AXI_ERR. No error stops the block or the write master.

Recovery
~~~~~~~~

A receiver reports each slice packet and each frame-header packet that it lost on the loss-report input ("Joist-VENC interface", section "Loss reports"). The block invalidates the rows of its reference that differ at the receiver, requests an intra frame when it can no longer tell which rows differ, and puts link slices on the default table set when the receiver may not hold the current one. Without reports, a refresh band of intra columns moves across the frame and brings the receiver's reconstruction back to the encoder's within a bounded number of frames.

Frame history
^^^^^^^^^^^^^

The block keeps a history of the current link frame and the four accepted link frames before it. Entry 0 is the current frame, which is the open link frame, or between frames the last accepted one. Each entry holds

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - age
     - frame starts of either mode since the frame's own, 0 for the frame started last, saturating at 2^15
   * - rows
     - R, the number of MB rows
   * - slice rows
     - min(SLICE.ROWS, R)
   * - range
     - ceil(VRANGE.VERTICAL / 16), the vertical vector range in MB rows
   * - intra
     - the frame was coded as an intra frame

An accepted link frame enters the history as entry 0 at its verdict, and the other entries move one place back, the oldest being dropped. JPEG and rejected frames never enter it, but their frame starts age every entry. The history is empty after reset. The block also keeps the age of the last accepted intra frame in the same way. An entry, or the last intra frame, whose age has reached 2^15 is too old to be named and is treated as absent, except that the history does not count as empty. While no intra frame is known, no report names a frame before it.

The slice rows of slice s of an entry are the rows s S to min(s S + S - 1, R - 1), with S its slice rows. A slice whose first row s S is not below R is past the frame.

Placing a report
^^^^^^^^^^^^^^^^

A report names a frame f, a slice s and a header flag. Frame numbers advance by one at every frame start and wrap at 16 bits, so the report is placed by its distance d = (FRAME_NUM - f) mod 2^16, with FRAME_NUM the number of the frame started last, and an entry of age e is frame f when d = e. The first matching row of the table below decides the outcome, in which the oldest entry is the oldest one that is not too old.

.. list-table::
   :header-rows: 1

   * - report
     - outcome
   * - the history is empty
     - none
   * - d >= 2^15, a frame not yet started
     - EVENT.LOSS_ERR
   * - d equals the age of entry k, the header flag clear, and slice s past that frame
     - EVENT.LOSS_ERR
   * - d equals the age of entry k
     - a report on frame k, below
   * - d is below the age of the oldest entry and equals none, a JPEG or rejected frame
     - EVENT.LOSS_ERR
   * - d is above the age of the oldest entry, or no entry is young enough, and above the age of the last intra frame
     - with the header flag set, the lost-header rule, and no other outcome
   * - d is above the age of the oldest entry, or no entry is young enough, otherwise: a report older than the history
     - the intra request, the live map cleared, EVENT.LOSS_INTRA, and with the header flag set the lost-header rule

A report on frame k is one of the following. A frame before the last intra frame is one whose entry is older than an entry with the intra flag set.

.. list-table::
   :header-rows: 1

   * - report on frame k
     - outcome
   * - slice report, k = 0
     - the slice rows of s in entry 0 are ORed into the pending rows
   * - slice report, k >= 1, the frame before the last intra frame
     - none
   * - slice report, k >= 1
     - the rows A are cleared in the live map and the rows B are ORed into the pending rows
   * - header report, k = 0
     - the intra request, EVENT.LOSS_INTRA and the lost-header rule
   * - header report, k >= 1, the frame before the last intra frame
     - the lost-header rule
   * - header report, k >= 1
     - the intra request, the live map cleared, EVENT.LOSS_INTRA and the lost-header rule

Every accepted report, whatever its outcome, raises EVENT.LOSS. A cleared live map holds every row invalid until the next rebuild at an accepted link frame start.

Widening
^^^^^^^^

A slice report on frame k >= 1 starts from the slice rows [a, b] of s in entry k. For each entry g from k - 1 down to 0, the rows are widened through g as follows. If g has the intra flag set, no rows remain and the widening ends, because an intra frame references nothing. Otherwise, with v, R and S those of entry g,

  a' = max(a - v, 0), b' = min(b + v, R - 1), b'' = min(S (floor(b' / S) + 1) - 1, R - 1),

and the rows become [a', b'']. The dilation covers every MB of g whose prediction can read a row of [a, b], and the extension to the last row of the slice holding b' covers the intra chains that carry an error down through that slice. Frames between k and 0 that are not intra have the size of frame k, so the rows never pass R - 1.

A is the result after widening through entry 1, the rows of the current reference that differ at the receiver, and for k = 1 it is the slice rows themselves. B is A widened through entry 0 as well, the rows of the current frame's reconstruction that MBs decided before the report may have read from A. Clearing A in the live map keeps every MB whose region check follows the report off those rows, and the pending rows carry B into the map of the next accepted link frame.

Report queue and timing
^^^^^^^^^^^^^^^^^^^^^^^

Reports wait in the queue given in "Joist-VENC interface", section "Loss reports". The block takes the report at the head of the queue, and places and widens it against the history as it stands at that moment, in a cycle in which no other report is being widened and no frame is between its frame-start cycle and its verdict. The widening ends within 16 cycles of the cycle in which it begins, and at the edge that ends it the live map, the pending rows, the intra request and the lost-header rule take its outcome. A region check that begins after that edge sees it.

A frame start waits while a widening is in progress, and never for the queue. After each widening one cycle passes in which no report is taken, so a frame-start condition that is met while reports keep arriving waits for at most one widening. Once the frame-start condition has been met, no report is taken in a later cycle until the frame's verdict. A report whose transfer completes in the cycle in which the condition is met, or later, is therefore taken after the frame's verdict, against the frame as entry 0 when the frame is an accepted link frame, and against the history from before otherwise. When the queue is empty and no widening is in progress, a report is taken in the cycle after its transfer, so a report whose transfer completes before the cycle in which the frame-start condition is met is taken against the history from before the frame, and the frame start waits for its widening.

A bound that holds whatever the state of the pipeline: a report transferred at edge t with q reports ahead of it in the queue or in their widening is seen by the region check of every MB whose record's header beat is accepted at edge t + 20 (q + 1) or later, when no frame starts between the two edges. When a frame is between its frame-start cycle and its verdict at edge t, the bound counts from the edge of that verdict instead of t, because no report is taken before it.

Lost-header rule
^^^^^^^^^^^^^^^^

While the rule is in force, every link slice whose first MB is decided uses the default set, named by identifier 0 in its slice header, whatever set is current. A slice emitted empty takes its set as if its first MB were decided when the block passes its first position. At the verdict of the next accepted link frame the rule ends, and that frame's header carries the code lengths of the current set (byte 140 is 1) even when the set has not changed since the last header that carried one. Its slices then use the current set again. The rule applies to link slices only. A JPEG frame always codes with the set in its own DHT, and the rule carries over JPEG frames unchanged. STATUS.LOST_HDR reads 1 while the rule is in force.

A receiver that gets a slice packet naming a set that it does not hold must conceal the slice and report it as a lost slice. After losing a frame-header packet, a receiver holds no set but the default until a frame header with code lengths arrives. The block relies on the slice reports after a lost header. When a built set is current, a later frame whose header does not carry code lengths, because the set has not changed, codes its slices with a set that the receiver lacks until the rule takes effect. When that frame is an intra frame, a report of the lost header names a frame before the last intra frame and only starts the rule, so without the slice reports the intra frame would be repaired by the refresh band alone.

Refresh band
^^^^^^^^^^^^

REFRESH.COLUMNS gives the band width W in MB columns, and W = 0 turns refresh off. Every accepted link frame takes a sequence number, one more than that of the previous accepted link frame, starting from 1 after reset and wrapping at 2^10. Every MB column x has two refresh records, R_ref(x) as of the reference frame and R_cur(x) as of the current frame, both 0 after reset. A record a is no older than a record b when (a - b) mod 2^10 is below 2^9. No record that the column or left rule reads in a frame falls 2^9 frames behind another, because every column of the frame is refreshed at least once in every 256 accepted link frames with W > 0. Columns outside a frame that has become smaller may fall further behind, and the intra frame of the next size change sets them again before any rule reads them.

At the verdict of an accepted link frame with sequence number n, every R_ref(x) takes R_cur(x), and then R_cur(x) takes n for every column of the band. The band is

.. list-table::
   :header-rows: 1

   * - frame
     - band
   * - an intra frame
     - every column
   * - W = 0
     - every column, and neither rule below applies in the frame
   * - W > 0, otherwise
     - columns p to min(p + W, C) - 1, with C the MB columns

The band's first column p is 0 in a frame whose previous accepted link frame was an intra frame or had W = 0. Otherwise p is the previous frame's p plus its W, or 0 when that sum is not below C. REFRESH_POS reports p and whether the last accepted link frame had a band of W > 0, and p as this rule gives it also for an intra frame and a frame with W = 0, which have no band of their own.

Column rule. A skip or inter candidate of the MB in column x is allowed only when R_ref(c) is no older than R_cur(x) for every MB column c that its luma prediction reads, the columns floor(clamp(16x + mv_x, 0, 16C - 1) / 16) to floor(clamp(16x + 15 + mv_x, 0, 16C - 1) / 16), which are at most two. Skip uses the zero vector and so tests column x. The chroma prediction reads no column outside them. MBs in the band therefore code intra or fallback.

Left rule. The left and corner samples of the MB in column x >= 1 that lie in the MB to the left (section "Intra prediction") are available only when R_cur(x - 1) is no older than R_cur(x), as R_cur stands after the frame's verdict. A receiver cannot rebuild the records, because it does not see the frames whose headers it lost, so every frame-header packet carries the left map of its frame, one bit per MB column (section "Packets"), and a receiver takes left availability from it alone. In an intra frame and in a frame with W = 0 every column but column 0 has its left samples.

A column refreshed in frame n depends only on columns whose records are no older than n, in the reference and in its own frame. With W > 0 the band passes every column within ceil(C / W) frames of the last unreported drop, and the reference is clean one frame later, so the receiver's reconstruction with co-located concealment matches the encoder's again within ceil(C / W) + 1 frames. An intra frame, a size change among them, sets every record. JPEG and rejected frames change neither the records nor p.

Counters and status
^^^^^^^^^^^^^^^^^^^

CNT_LOSS counts accepted reports, CNT_LOSS_ERR those with EVENT.LOSS_ERR, and CNT_LOSS_INTRA those that raised the intra request. STATUS.LOSS_BUSY is 1 while a report waits in the queue or is being widened, STATUS.LOST_HDR while the lost-header rule is in force, and STATUS.INTRA_REQ while the intra request stands. A reset empties the queue and the history, clears the rule, the records, the sequence number and p, and forgets the last intra frame.
