Joist-VENC specification
========================

Joist-VENC is the back end of a low-delay video encoder. It takes MCU records from a motion-estimation stage and produces a sliced bitstream on one 480 MHz clock. A register selects, per frame, ITU-T T.81 baseline JPEG or the link mode, a predictive 4:2:0 format of the block's own. This release contains the JPEG mode. Every frame is coded in slices of whole MCU rows, every slice leaves as one AXI4-Stream packet, and no slice exceeds its bit budget. The ports and registers are specified in "Joist-VENC interface", and the ports between units in "Joist-VENC unit interfaces".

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

A frame is rejected at frame start when MODE is the link mode, which this release does not contain, when WIDTH or HEIGHT is 0 or above 4096 or 2176, when SLICE.ROWS is 0, or when the budget check in section "Rate guard" fails. A rejected frame raises EVENT.REJECT, emits nothing, and its records are accepted and discarded with EVENT.EXTRA_REC until the next start-of-frame record.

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

A frame whose shadowed CTRL.ADAPT is set counts its symbols into one histogram bank, one count per symbol of each table, saturating at 2^24 - 1. A frame with ADAPT clear is not counted, so the counts of a build always come from exactly one frame. At the end of a frame whose shadowed CTRL.ADAPT is set, jv_huff swaps the banks and builds all five tables from the finished bank, and the next frame does not start until the build is over. The build works per table as follows.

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

jv_mbuf knows the next MCU position P of the open frame. A record whose address equals P is stored, and a job for P is issued. A short record (TLAST before its last beat) or an overlong one (no TLAST on its last beat, excess beats consumed up to TLAST) raises SHORT_REC or LONG_REC and becomes a fill MCU. A record whose address lies ahead of P in raster order inside the frame raises ORDER, fill MCUs are issued for the positions it skipped, and the record is then taken at its own address. A record behind P or outside the frame raises ORDER and is discarded. A record without sof that arrives while no frame is running, because it follows the frame's last position, precedes the first frame after reset or belongs to a rejected or aborted frame, is discarded with EXTRA_REC.

A start-of-frame record always closes the open frame. If positions remain, jv_mbuf raises CUT_SHORT and issues fill MCUs for them, so every restart interval stays exact and the frame ends with EOI. The record then waits as the start of the next frame.

When a code look-up fails parity, jv_pack drops that symbol and every later symbol of the frame, pads the open byte (stuffing it when the padding makes it 0xFF), writes EOI and ends the packet. No FRAME_DONE is raised for such a frame. How many of the frame's MCUs were coded before the failing look-up depends on the timing of the pipeline, so SLICE_BITS and the counts of later record events of an aborted frame are not specified exactly. jv_mbuf issues a JOB_ABORT in place of the frame's remaining jobs, unless its last job has already been issued, and discards the rest of the frame's records with EXTRA_REC. The frame has ended once the abort has passed through jv_md and jv_sym.

No error stops the block. Every slice or frame that ends early is closed with padding and a marker, so the stream stays well formed.

Latency
-------

jv_mbuf forms the slice-end gate of "Joist-VENC interface", section "Record acceptance", from hdr_done_i, md_idle_i, sym_le1_i and an empty job queue. Behind the gate the slice's last MCU waits behind at most one MCU of symbols, which keeps its TLAST within the 1,200-cycle target given there.

Link mode rules
---------------

The link mode is not built. The following rules belong to it and are part of this specification, because the JPEG path shares the state that they decide.

* After reset, and whenever the link frame size changes, an intra frame is required. The request clears only when a link frame has been accepted and coded as intra.
* Rejection is decided first at a link frame start. Pending invalid rows and a forced-intra request are cleared, and the refresh band and its records advance, only for an accepted frame.
* Rows per slice and the vertical vector range of the current frame and of the four frames before it are kept, so a loss report is mapped to rows with the values of the frame it names and widened for each elapsed frame with that frame's range.
