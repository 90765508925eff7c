Test plan
=========

The block is verified against one transaction-level model, dv/model/jv_model, written from the specification without reading the RTL. The top-level tests drive every port of jv_venc through cocotb 2.1 with pyuvm, cocotbext-axi and cocotbext-apb, compare every output packet with the model, and read the streams back with libjpeg-turbo's jpeg_read_coefficients, the model's own decoder and ffmpeg. jv_xfm, jv_huff and jv_pack have testbenches of their own. Every test runs on fixed seeds from random initial state, with assertions on and a cycle watchdog, under ``make test`` unless noted.

Suites
------

.. list-table::
   :header-rows: 1

   * - suite
     - tests
     - checks
   * - model
     - pytest of dv/model/tests
     - model streams decode in libjpeg-turbo, the model decoder and ffmpeg, the integer DCT against SciPy, the builder's codes against an independent optimum, the guard never over budget, decoder rejects malformed streams
   * - common
     - FIFO and RAM wrappers, flop and macro builds, reset synchronizer
     - order, contents and rates against Python references
   * - xfm
     - six tests
     - bit-exact transform and quantizer, DC equal to the block sum over 8, SciPy agreement outside the 1/64 exclusion, rates, latency, reset mid-block
   * - huff, huff_canon
     - twelve tests
     - lengths and codes against the reference, prefix-free sets with the all-ones code unused, optimal cost for a 16-bit limit, one-symbol, Fibonacci and equal histograms, minimum codes 0, 0, 4, 10, 26, 58, histogram hazards, build cycles
   * - huff_sets
     - test_parity_default_per_slice, test_set_id_wrap, test_hist_saturation_near_limit
     - jv_huff whole against the model's builder: the per-slice default flag after parity errors, set identifiers 1 to 255 and then 1 over 283 frames with parity errors before and after the wrap, and a luma DC count held at 2^24 - 1 after a bank preloaded 2,048 events short of it
   * - intra
     - test_frames_random, test_ties, test_last_columns, test_timing, test_reset_mid_mb
     - predictors, SAD choice and tie order, residuals and reconstruction against a Python reference, the last MB columns, chain latency, reset in mid-MB
   * - md_link
     - test_link_frames, test_link_guard, test_link_abort, test_link_reset, test_link_random, test_link_close, test_link_region, test_link_drops, test_link_slice_set, test_link_header_abort
     - jv_md with the real transform and intra chain against the model's decisions, costs and guard, aborts, resets, region checks, dropped MBs, the set of each slice and the commit rate
   * - sym
     - test_link_symbols, test_link_abort_and_jpeg, test_link_dropped, test_drop_rate
     - link-mode symbols and side information against the model, aborts between JPEG and link frames, dropped MBs and their rate
   * - recw
     - test_frames_with_backpressure, test_full_range_addresses, test_throughput, test_errors_and_stalls, test_lost_rows, test_reset_mid_traffic
     - burst addresses and data against the tile layout under AW, W and B backpressure, address range, write rate, error responses, the rows reported lost, reset with bursts outstanding
   * - band, band_cols5
     - band_random_frames, band_narrow_sweep, band_width_zero_seams, band_reset_in_traffic
     - jv_md_band at 256 and 5 columns against a reference of the refresh records: the band position, the column rule of every check, the left rule of every request, and left_map_o in every cycle, over more than 4,096 frames with intra frames, size changes, W = 0 and resets in mid-traffic
   * - pack
     - sixteen tests
     - header bytes per chroma format, random streams with backpressure, rates, a stuffed 0xFF before a marker, parity aborts, libjpeg-turbo decode, reset mid-frame, link frame headers with and without code lengths and with left maps of 1 to 256 columns driven from the testbench's own maps, link slices, parity errors in slices and in the header's code lengths
   * - top_regs
     - RegisterAccess, LossReports, ReferencePortIdle, ResetFirstAccess, ResetMidTraffic, SliceLatency, Throughput, RegisterMap, EventSources, EventsMeeting, LossEvents, ResetFirstCycle
     - registers and interrupts, the first transfer at edge 259, resets in mid-traffic, the DR-1 latency, cycles per MCU and build cycles, every word from 0x000 to 0x3FC against the register map with walking ones and zeros on every RW register, each access type, every QT entry and the access-phase cycle of every kind of APB response, each EVENT bit from a directed case with its counter, IRQ_EN and irq_o one edge later, SHORT_REC and LONG_REC one edge after the beat that shows them and REJECT and BUILD_DONE within the STATUS reads around their field's fall, SHORT_REC, LOSS and AXI_ERR at one edge with an EVENT clear or a counter write there, reads completing around a counter's change, LOSS_ERR and LOSS_INTRA from reports on a link frame, a JPEG frame, a slice past its frame and a frame not yet started, with LOSS_BUSY from the transfer edge and an EVENT clear and a counter write around the set edge of LOSS_ERR, and a reset alone in mid-traffic in each mode with an APB write, a start-of-frame header, a loss report and a write response all completing at edge 259
   * - top_frames
     - RandomFrames, MotionJpeg, BackToBack, Wide4096, StuffedStraddle, RandomBudgets, BudgetLimits, RecordErrors, CutShort, ParityError
     - every chroma format and size class, adaptation on and off, DR-2, DR-5, DR-8, DR-9, DR-11, budgets and record errors
   * - top_review
     - ParityMidFrame420, ParityMidFrameGray, ParityAdaptOff, BudgetManyRows, BudgetShortLastSlice, RejectedFrameKeepsState, SliceLatencyShortLast, CutShortThenSofAhead
     - the cases of the second design review and the latency of short last records
   * - top_rules
     - FrameNumbers, RejectedAdaptiveFrames, LossQueueCapacity, DiscardedRecordLengths, WideningShortOfLastRow, HeaderOnlyAheadInSlice
     - frame 0 as the first frame after reset in TUSER, the link packets and FRAME_NUM, then one more at every frame start of either mode, rejected frames included, and again after a second reset, rejected adaptive frames of either mode with and without a set pending that leave BUILD_CYCLES unchanged, STATUS.BUILD_BUSY low and the next build to its own frame's counts, five loss reports taken back to back from idle and a sixth held until the first widening has ended, and short, overlong and header-only records behind P, outside the frame and in the link mode ahead within the open slice that raise ORDER alone, while a record taken at its own address after a gap raises SHORT_REC or LONG_REC, a lost slice reported two and three link frames late in frames of five MB rows with one row per slice and a vertical range of one row and of none, whose widened rows end above the last row and bring the receiver back in the next frame, and a header-only link record ahead of P in the open slice away from its first MB, which raises ORDER alone and ends the slice after the MB before P while the next record is taken whole
   * - top_corner
     - FirstTransferEdges, ResetEveryPortMidFrame, FrameStartWrites, EventClearCoincidence, SizeLimits, LinkModeRejected, SmallAndNarrowFrames, RecordsCutInLastBlock, LongOutputStalls, SofWhileInFlight
     - the first transfer on every port at edge 259, held over reset or offered then, resets in mid-frame with traffic on every port, writes and loss reports in the frame-start cycle, event and counter clears around the set cycle, rejection for every size, slice and mode reason, single-sample, narrow and 2176-tall frames, records cut in the last block or on the header beat, output stalls of thousands of cycles, and a start-of-frame header taken while the previous frame drains
   * - top_cover
     - DefaultTableSweep, DcGroupsAdapted, AbortInsideRecord, HeaderOnlyWhileQueueFull, SliceBytesMaxMeeting, LinkSliceEndsOutputFull
     - every DC category and run/size symbol of the default tables in luma and chroma with adaptation off, an adapted DC table with rare low categories against FB_BOUND and the frame-start check at and one below the limit, a parity error while a record's samples are stalled, a header-only record behind a full queue, a SLICE_BYTES_MAX write swept across the cycle in which a slice's byte count is taken, and link slices of noise at quantization entries of 2 whose ends and openings wait for room in the output queue while the output takes one beat in 8 to 16 cycles
   * - formal_pack_bits, formal_huff_canon, formal_md_guard
     - one random test per formal harness
     - the harness assertions and assumptions under random legal inputs for several thousand cycles
   * - top_link
     - LinkSequences, VectorsPastEdges, FallbackFromFirstMb, BudgetBelowLimit, QuantEntryOne, IntraRequests, LinkSliceLatency, CountedBits, CyclesPerMb, ExtremeResiduals, LastMbBudget, WriteErrors, LinkRecordErrors, ResetMidLinkFrame, FrameDoneTiming, HeaderOnlyRecords, VectorExtremes, SetsFromJpegFrames, RejectionsKeepState, RefreshBandMaps
     - link sequences of three sizes with panning, still and fresh content and pauses on every port, every MB type and intra mode decided, vectors past every frame edge and beyond VRANGE, a budget at the frame-start limit that makes every MB a fallback and one below it that is rejected, an entry of 1 in either table of the frame's bank, intra frames after reset and after a size change but not after JPEG frames or a rejected frame, the DR-1 latency with all-nonzero MBs, SLICE_BITS across changing vector predictors, cycles per MB without backpressure with the slowest of an intra and three predicted 256x96 frames plus BUILD_CYCLES over the 8,160 MBs of a 1920x1080 frame asserted at most 450, residuals of plus and minus 255 at entries of 2, a budget that the last MB's cost decides, write error responses, record errors, a reset with writes outstanding, FRAME_DONE after the later of the last beat and the last write response, header-only records at slice and frame ends, in an ended slice and after the last position, vector differences of plus and minus 510 and vectors at and past VRANGE with equal-cost ties, reference addresses above 2^36, table sets installed by JPEG frames between link frames with the admission limit on the larger fallback bound, and invalid rows kept over eight rejected link frames and a JPEG frame, and refresh bands of 1, 2, 3 and 8 columns with W = 0 between them, whose header left maps and intra left samples must match the model
   * - top_link_err
     - AxiWriteErrors, RegionEdges, ShortAndLongRecords, MisplacedRecords, CutShortLink, ParityMbData, ParityLinkHeader, HeaderOnlyInEndedSlice, ResetMidLinkTraffic
     - SLVERR and DECERR on luma and chroma tiles with AXI_ERR, its counter and irq_o, stray responses, vectors past every edge and corner and of 16 rows and more against invalid rows at and off the edges, clamped vectors that must stay allowed, short and overlong records at the first, a middle and the last MB of a slice and the last MB of the frame, records ahead across none, one and two slice boundaries, behind and outside the frame, frames cut short mid-slice and at a slice boundary, parity errors on luma look-ups in the first slice and side look-ups in the last, a parity error while the frame header reads the code lengths, header-only records among the rest of an ended slice, at the first MB of the next slice and as the last record of the frame, and resets with AW, W or B pending while records are accepted and the output is held, with the first transfer on every port after each reset
   * - top_recovery
     - LateSliceReports, ReportPlacement, StartCycleBound, ConditionCycleReport, LostHeaders, UnknownSetReports, IntraChains, LastSliceNextFrame, FullRateReports, ReportsBeforeIntra, HeaderDuringJpeg, DescriptorChanges, ResetMidRecovery, DropAndRefreshSmall, BandVectors
     - slice losses reported 0 to 6 frames late, between frames and at idle points inside a frame, reports swept across the frame-start cycle, a report in the frame-start cycle against the bound counted from the verdict and one in the cycle in which the frame-start condition is met, reports naming future, JPEG, rejected and too old frames and slices past the frame, lost headers with adaptation every frame and every fourth frame and a header report inside a frame with the default-set slices after it (DR-7), a lost header with a new set followed by an intra frame by a size change and recovered through the receiver's slice reports, intra chains below a lost slice (DR-10), last-slice losses reported at three points of the next frame (RR-1), reports at full rate across frame starts against the start delay without reports (RR-5), reports on frames before an intra frame and before a size change (RR-4), a lost-header report during a JPEG frame (RR-2), rows per slice, vertical range and W changed between frames with W from 8 to 0 and back (RR-3), a reset while reports stream and a report in the first cycle after it, drop and refresh for W of 1, 2 and 3 on five columns with the scene panning both ways, and vectors on both sides of the band and past the frame edge (DR-6)
   * - top_recovery_rules
     - ReportBound, AgeLimit, EmptySliceSet
     - the bound of 20 (q + 1) cycles with 0 to 3 reports ahead while MBs are decided, history entries and the last intra frame reaching an age of 2^15 over 32,771 rejected frame starts, and the set of a slice emitted empty under the lost-header rule, each described in section "Recovery"
   * - top_full_frame
     - FullFrame4096
     - a 4096x2176 frame against the model, libjpeg-turbo and ffmpeg, under ``make test-long`` outside CI
   * - top_link_full_frame
     - FullFrameLinkPair
     - an intra and a predicted 1920x1080 link frame with adaptation, checked like every link frame, and each frame's cycles plus its table build over its 8,160 MBs asserted at most 450 per MB (DR-12), under ``make test-long`` outside CI
   * - top_recovery_full_frame
     - DropAndRefresh1080
     - drop and refresh on 1920x1080 frames in four-row slices for W of 16 and 24, under ``make test-long`` outside CI
   * - huff_sets_long
     - test_hist_saturation
     - a luma DC count taken to 2^24 - 1 and past it by real events alone, under ``make test-long`` outside CI

Link-mode frames
----------------

In the link suites the reference write master drives a frame store, cocotbext-axi's AxiRamWrite with its own pauses on AW, W and B, which can also answer chosen bursts with SLVERR or DECERR and send responses that answer no burst. A monitor checks that every burst has the address and length of section "Reference frame in memory" in MB coding order, full strobes and the fixed fields, that at most four bursts wait for a response, and that nothing is written outside a link frame. Before each frame the target buffer is filled with noise.

A motion-estimation model forms every record from the buffer that STATUS.REF_BUF names after the previous link frame, read through the tile layout with that frame's REF_BASE, REF_STRIDE and REF_CHROMA. It searches integer vectors within plus or minus 4 samples by luma SAD, takes the first of equal sums in order of city-block length, then vertical and horizontal component, and forms both predictions with the clamping rule of the specification, section "Record and prediction". Directed tests set the vectors themselves. The model's own prediction and record builder are checked against these records.

For every accepted link frame the tests check:

* every packet against the model, byte for byte, with TUSER kinds 2 and 3, and the packet framing, CRC and length field on their own,
* the buffer the frame wrote against the model decoder's reconstruction, sample for sample, and the reference buffer of the frame unchanged,
* every slice packet within BUDGET,
* STATUS, FB_BOUND, SLICE_BITS and every EVENT bit and counter against the model,
* that a frame coded after reset or a size change holds no skip or inter MB,
* that the bursts cover exactly the MBs that the model codes, and that the tiles of the positions after a slice's early end keep the noise written before the frame,
* for a slice that ended early, was emitted empty or was cut by a parity error, that the model decoder reads the MBs the model coded, or packed whole, and nothing else,
* that no skip or inter MB of the block's own packets predicts from a row that the testbench itself saw lost, from the error responses it sent and the slices that did not arrive whole.

The model takes the rows of the bursts that the frame store answered with an error as pending invalid rows. After a parity error on MB data, the test reads from the block's slice headers which slice first uses the default set, gives it to the model, and requires it to come after the failing slice, never to go back within the frame, and to come no later than the first slice that starts eight MBs after the failing look-up. In top_link_err the frame after an error is built from its reference, with the MBs next to the invalid rows moved from them, and the test checks that the model without the invalid rows would have coded some MB as skip or inter from them, so the check of that frame has something to catch.

A rejected link frame must emit nothing, write nothing and leave STATUS.REF_BUF and STATUS.INTRA_REQ unchanged.

Mutants
-------

dv/mutants/table.tsv lists the mutants drawn by tools/draw_mutants.py, each with the test that must catch it. ``make mutants`` applies each one to a copy of rtl/ and runs that test. A mutant that no test can catch gets an equivalence proof by eqy instead, named in the table.

The script draws half of its lines from control logic and half from the datapath. It skips the lines of assertion macros and of ``ifndef SYNTHESIS`` blocks, because they hold checks rather than logic. The six mutants of jv_recw, jv_intra and the inverse transform of jv_xfm (M025 to M030) were drawn in one draw, once the suites recw, intra and xfm passed, with this command:

.. code-block:: sh

   python tools/draw_mutants.py --count 6 --seed 25 rtl/jv_recw.sv rtl/jv_intra.sv rtl/jv_intra_line.sv rtl/jv_intra_neighbors.sv rtl/jv_intra_pkg.sv rtl/jv_intra_pred.sv rtl/jv_intra_sad.sv rtl/jv_xfm_dequant.sv rtl/jv_xfm_idct.sv rtl/jv_xfm_inverse.sv

The six mutants of the loss unit and the refresh band (M032 to M037) were drawn in one draw, once the suites md_link and band passed with the recovery RTL, with this command:

.. code-block:: sh

   python tools/draw_mutants.py --count 6 --seed 61 rtl/jv_md_loss.sv rtl/jv_md_band.sv

New rows are numbered after the highest id in the table, because M027 left it. Each is caught by a unit suite. test_link_loss of md_link requires the report queue to drain within 20 (q + 1) cycles of the last transfer, the bound of section "Report queue and timing" of the specification with q at most four, so that M032, which takes a report in every cycle the queue has room, fails there rather than at the watchdog, after about eight minutes. M036 sets resend_o out of reset. jv_pack reads it only from a verdict on, after frame_begin_i has cleared it, so the fault shows only at the port of jv_md, and test_link_loss checks that resend_o and lost_hdr_o are low before the first frame.

M015 and M018 were drawn before the script skipped checks. They sit in an assertion of jv_xfm and in the Kraft sum check of jv_huff_build, so the assertion that contains the fault is what fails.

M026 changes the reset value of the flag in jv_intra_line that marks the line above as read. The flag is read only while the block engine is out of idle, and the engine leaves idle only at an MB start, which also clears the flag, so no test can see the fault. eqy starts its partitions from any state and cannot prove an equivalence that holds only from reset, so M026 is waived. dv/mutants/eqy/jv_intra_line_reset.sby proves from reset, by k-induction, that a copy of the mutated flag kept beside jv_intra equals the product's flag whenever the engine is out of idle (``sby -f jv_intra_line_reset.sby`` in that folder). ``make mutants`` accepts at most two waived mutants.

The last full run of the table, with the link mode integrated, gave the first two rows below. The third row comes from a run of M032 to M037 alone with the recovery RTL.

.. list-table::
   :header-rows: 1

   * - mutants
     - drawn
     - killed by a test
     - proved equivalent by eqy
     - waived
   * - M001 to M024
     - 24
     - 23
     - 1
     - 0
   * - M025 to M030
     - 6
     - 5
     - 0
     - 1
   * - M032 to M037
     - 6
     - 6
     - 0
     - 0

Formal and coverage
-------------------

``make formal`` runs SymbiYosys on three harnesses in formal/. The packer harness proves by bounded model checking to depth 16 that no payload bit is lost or invented (no_bit_lost_a), that a byte group never ends on 0xFF, and the packer's own assertions. The builder harness proves to depth 20, which holds one whole build, that the first codes follow the recurrence, that every length's last code fits its length and that count and base match a wide reference, which together make the code set prefix-free. The rate guard harness drives jv_md_guard with frames of up to three MCU columns and two MCU rows, any budget, code lengths of up to 16 bits in both table sets, and packer reports of D anywhere between the counted bits and their allowance. It checks the frame-start verdict, FB_BOUND, the lengths and fill cost handed to the bit counter and every MCU decision against a reference written from section "Rate guard" of the specification. The first frame starts in the cycle after reset. The check task allows any timing of results, reports and commits and proves to depth 40, which holds the frame-start check and the first MCU. The prove task takes every result and commit as early as the guard allows and proves to depth 48, which holds the first three MCUs of a slice, the third decided on a reported D. Both show that each decision equals the specification's, that U + c + (n - 1) F <= B holds for the chosen cost, and that B - U < n F never occurs in an admitted frame, so the fallback is never forced. The cover task reaches a rejected frame, fill, abort and fallback MCUs, a second slice, and coded and fallback MCUs from the third of a slice on within depth 48. Larger frames, MCUs past the third of a slice, a second frame after an accepted one and a reset during operation are left to simulation. The region harness proves by k-induction at depth 4 that jv_md_refmap allows skip and inter exactly when every MB row that the clamped prediction reads is valid, for up to 136 rows, any vertical vector, marks from all three sources in every cycle and resets at any time, and that the map and pending rows follow the rebuild rule of section "Reference map and region checks" of the specification. The link budget harness drives jv_md_decide with jv_md_frame for frames of up to three MB columns and three rows, both table sets free, any region-check results and candidate bit counts up to their bound, and proves by k-induction at depth 4 that every committed MB keeps U + b + (n - 1) F within BUDGET - 135, that SLICE_BITS equals U and that each slice keeps one set. Both checkers are bound into md_link and every top-level suite, so their properties also run as concurrent assertions in simulation. The harnesses above also run under ``make test`` as a formal suite, with random legal inputs and its assumptions checked as assertions. 

The refresh band harness drives jv_md_band at COLS = 4 (task prove) and COLS = 6 (task wide) with any sequence of accepted link frames, intra or not, of any REFRESH.COLUMNS including 0, a frame size that changes only at an intra frame, and column checks with any horizontal vector. Its checker keeps R_ref and R_cur of every column as 10-bit sequence numbers, the band's first column p and the sequence number, as section "Recovery", subsection "Refresh band" of the specification gives them. Both tasks prove by k-induction at depth 8, in 7 s and 15 s, that chk_skip_ok_o and chk_inter_ok_o equal the column rule over the luma columns clamped at both edges, that left_ok_o and left_map_o equal the left rule, and that band_o carries p and the sequence number. The induction holds because the records of the frame's columns lag the sequence number by at most one sweep of the band. The sequence number keeps its full width, because SEQ_W is a package constant. The loss harness drives jv_md_loss at ROWS = 6 with JPEG, rejected and accepted link frames of any size, slice rows and vertical range, and with one report at a time of any frame number, slice and header flag. Its checker keeps the history of section "Recovery" and places and widens each report as subsections "Placing a report" and "Widening" give it. Task bmc shows by bounded model checking to depth 16, in 158 s, that clear_o and mark_o carry exactly the rows A and B of a slice report, and the slice rows of one on the current frame, once per report and only when the report calls for them. Depth 16 holds a widening through one earlier frame, and the cover task reaches a widening from entry 4 at step 26 in 48 s. Queued reports and deeper widenings are left to simulation. The range is held below 2^ROW_W rows, because the unit keeps it in a row-sized field (a ROWS below 16 would wrap a range of 16 rows), and at ROWS = 6 every range from 5 rows up widens alike.

``make coverage`` merges Verilator's line and branch coverage of the suites top_regs, top_frames, top_review, top_rules, top_corner, top_cover, top_link, top_link_err, top_recovery and top_recovery_rules, applies the exclusions of dv/coverage_exclusions.txt, each with its reason, and fails below 90% of lines or branches, when an exclusion matches no point, when a line-range exclusion matches a point that ran, or when a listed suite is missing. It also refuses a function in rtl/ that returns before its last statement, because Verilator 5.052 does not count the lines of such a function. Both run outside CI, and ``make gatesim`` runs the synthesized netlist from unknown state in Icarus: every control output must be known from reset on, and a one-MCU grayscale frame and a link pair of 2 x 2 MBs, an intra frame and a predicted frame with skip, inter and intra MBs, must match the model, the pair with its reference writes.

Protocol models
---------------

The recovery rules of the specification, section "Recovery", were model-checked in Murphi before their RTL was written. ``make model`` runs two models from dv/protocol/ with rumur, outside CI. tools/model.sh writes each checker in C, compiles it with ``cc -O2 -mcx16 -pthread`` and runs it with two threads under a limit of MODEL_TIME seconds (300 by default). The target fails when a checker finds an error or a deadlock, misses one of its covers, cannot be built or reaches the limit. Fields that a state does not use are undefined, so that equal states compare equal.

The message model, recovery_messages.m, holds the encoder's recovery state: FRAME_NUM, the frame history with each entry's age and intra flag, the age of the last intra frame, the live map, the pending rows, the intra request, the lost-header rule, whether the current set is a built set and whether a link frame header has carried it, the sequence number, both refresh records of every column and the band position. A link frame start and its verdict are one step, and every link frame is accepted. The MBs are then decided one at a time in raster order, each as any candidate that the region check, the column rule and the intra frame allow: fallback, intra, skip, or inter with a vertical vector of 0, 8 or 16 samples either way and any one or two columns that a horizontal vector within 16 samples reads. Intra reads the MB above, to the left and above-left when the specification makes them available. A link drops any slice packet and any frame-header packet. The receiver conceals a lost slice with the co-located MBs of its own reference. It holds the default set and the last set whose code lengths reached it, but the default set alone from a lost header until a header carries code lengths, and it treats a slice on another set, or of a frame whose header it lost, as lost. It reports every lost header once, and lost slices as given for each variant below. The report channel is an in-order queue of two reports, each delivered after any delay, and the encoder applies a report in one step between two MB decisions or between frames, by the tables of sections "Placing a report" and "Widening". A report whose outcome is EVENT.LOSS_ERR is an error, because the receiver of the model names only link frames that it lost.

The message model runs in two variants, which tools/model.sh derives from the one file.

* The taint variant reports every slice that the receiver treats as lost. It watches one reported loss at a time and marks every MB whose reconstruction may differ at the receiver because of it. It fails when a skip or inter MB decided after that report was applied reads a marked MB, and when a slice names a set that the receiver does not hold while no header report is on its way. It has one MB column and W = 0. The column rule and the left rule only take candidates and neighbours away, so without them the model reaches a superset of the marked rows, and a second column adds no row that a report must cover.
* The convergence variant has two MB columns and W = 1, drops slice packets without reports, and raises the intra request at any time in place of reports. It fails when the receiver's reconstruction differs from the encoder's at the end of a frame that starts ceil(C / W) = 2 or more frames after the last drop, that is, after ceil(C / W) + 1 frames counting the frame of the drop.

.. list-table:: Message model sizes
   :header-rows: 1

   * - parameter
     - taint
     - convergence
   * - MB columns and rows
     - 1 x 4
     - 2 x 4
   * - rows per slice, slices
     - 2, 2
     - 2, 2
   * - VRANGE.VERTICAL
     - 16 (1 MB row)
     - 16 (1 MB row)
   * - W
     - 0
     - 1
   * - history entries
     - 3
     - 3
   * - FRAME_NUM, sequence number
     - 3 bits each, same comparison rules
     - 3 bits each, same comparison rules
   * - reports in the channel
     - 2
     - none

With FRAME_NUM of 3 bits an age saturates at 4, and the channel delivers every report before its distance reaches 4, as the specification assumes of 2^15. Three entries keep every case of the placement tables reachable, and rows of two slices of two rows keep the extension of the widening to the end of a slice (DR-10). The covers of the taint variant reach a slice report on the current frame, one widened through two frames, one on a frame before the last intra frame, a header report on an earlier frame, reports older than the history with and without an intra frame after them, a slice on a set that the receiver lacks, slices on the default set under the lost-header rule, and skip or inter decisions while an applied report's MBs still differ.

The cycle model, recovery_cycles.m, steps one clock cycle per rule. It holds the occupancy of the report queue of four, the widening with its cycle count, the frame-start condition, the frame-start cycle, the verdict, which comes 2 to 6 cycles after the frame-start cycle, and the open frame. Every widening lasts any number of cycles from 1 to 16. A report is taken in a cycle without a widening in progress, outside the frame-start cycle and its verdict window, and not while a met frame-start condition waits. The frame starts in the first cycle after its condition in which no widening is in progress. One report at a time is watched from its transfer to the edge that ends its widening. The model fails when a frame start waits for more than one widening or lets a report be taken while it waits, when a report transferred in the frame-start cycle, the verdict window or the cycle in which the condition is met is taken before the verdict, when a report transferred before that cycle with the queue empty and no widening in progress is taken after the frame start, when the widening of a report with q reports ahead of it ends after edge t + 20 (q + 1) with no frame start in between, counted from the verdict when the report arrived during a verdict window, and when more than q + 1 frame starts pass over a waiting report, which bounds the wait of every report. rumur's own check finds no deadlock. A region check reads the live map as it stands at the start of its cycle, so it sees a report from the cycle after the edge that ends the widening, as the specification states. The model holds no report contents, which the message model covers.

.. list-table:: Results
   :header-rows: 1

   * - model
     - states
     - time
     - measured by
   * - message model, taint variant
     - 3,632,135
     - 23 s
     - ``make model``
   * - message model, convergence variant
     - 1,133,485
     - 12 s
     - ``make model``
   * - cycle model
     - 2,207,324
     - 12 s
     - ``make model``

The times are wall-clock times on two threads of a shared machine and vary with its load. Each check was also seen to fail on a changed copy. The convergence variant fails with a target of ceil(C / W) frames and with the left rule removed, the taint variant fails when the widening stops at b' instead of the end of its slice, and the cycle model fails when a report may be taken while a frame start waits and with a bound of 15 (q + 1) cycles. The tightest bound that holds is 16 (q + 1).

These parts of recovery are left out. JPEG and rejected frames, which only age the history and may install a set, are left out of the taint variant, because with them it does not finish in five minutes. Run by hand on four threads with them, it explored 28 million states in ten minutes without an error and without finishing, which is no result. Size changes, changes of VRANGE, SLICE.ROWS and W, parity and write errors, reset and the wrap of the table-set identifier are left out of both models. The convergence variant has no report channel and no lost headers, so the convergence target is checked for unreported slice drops only, as the requirement states it, and the lost-header rule is checked by the taint variant. Verdict windows longer than 6 cycles are left out of the cycle model, because no report is taken during a window and the bound counts from its verdict.

Findings
~~~~~~~~

The cycle model found one fault. As first written, the bound counted from the transfer edge t even when the report arrived in the frame-start cycle of a frame, and no report is taken before that frame's verdict. With the verdict 6 cycles after the frame-start cycle and a widening of 16 cycles, the widening ends at edge t + 22 against a bound of t + 20. jv_md_guard gives its verdict about 25 cycles after frame_begin_i, so the design would miss the bound with any widening. The specification now counts the bound from the verdict for a report that arrives while a frame is between its frame-start cycle and its verdict. StartCycleBound transfers a report in the frame-start cycle of a link frame, naming the last slice of the previous link frame, presents the frame's records at once with vectors into that slice's row, and expects every MB whose header beat is accepted at the verdict edge plus 20 or later to avoid the cleared row, and the report to be placed with the new frame as entry 0.

These decisions were made while writing the models and are in the specification or in the models:

* A report transferred in the cycle in which the frame-start condition is met is taken after the frame's verdict, because the frame starts in the next cycle, and no report is taken after that cycle until the verdict. The specification said nothing of this cycle. ConditionCycleReport transfers a report naming the last accepted link frame in the cycle in which a start-of-frame header is taken with STATUS.FRAME_OPEN low, and expects it placed with the new frame as entry 0, so that it clears rows in the live map rather than marking the slice pending.
* A receiver conceals and reports as lost a slice on a set that it does not hold. Without these reports, an intra frame that follows a lost header that carried code lengths is lost at the receiver, and the report of the lost header names a frame before the last intra frame, so it only starts the lost-header rule. The specification now states the receiver's duty. UnknownSetReports loses the header of a link frame that installs a new set, makes the next link frame an intra frame by a change of size, delivers the header report during that frame, and expects the model decoder to match from the frame after the intra frame once the receiver's slice reports are applied.
* A slice takes its set and its first MB's region check at the same moment, so no report falls between the two.
* A receiver reports a lost header once and does not report the slices of that frame.
* The report channel holds two reports, and the encoder waits at the end of a slice whose report finds the channel full. The link drops a header only while the channel has room.

Link-mode rules without a top-level test
----------------------------------------

These rules of the specification are built and have no test at the ports: the reference map at 136 MB rows, which the region proof covers, SLICE.ROWS above the MB rows of a frame at the admission limit, LAMBDA near 65535, the guard state of a slice that follows an early end under a tight budget, and a fallback chosen by cost while the guard allowed intra. The wrap of the table-set identifier runs in huff_sets only.

Recovery
--------

The recovery tests in top_recovery and top_recovery_rules check every link frame as above and add the following. The link between the bitstream output and a receiver, the model's LinkReceiver, loses chosen slice and header packets, and the receiver conceals a lost slice with the co-located MBs of its reference. The receiver takes the left availability of each column from the left map of the frame header that it received, and the map in every header that the block sends must equal the testbench's own left rule. Where a test requires it, the receiver's picture must equal the frame store's from the first frame that starts after a report, or within ceil(columns / W) + 1 frames of the last unreported drop.

Each report goes through the testbench's own implementation of the rules of the specification, section "Recovery" (history, placement, widening, lost-header rule, map and refresh records), and through the model, and the two outcomes must agree. The model takes each report at the point where the block took it: between frames, or at an idle point inside a frame, where the record input is held until the pipeline has drained and the rest of the frame follows once STATUS.LOSS_BUSY reads 0. Frames are then compared byte for byte. STATUS.LOST_HDR, STATUS.INTRA_REQ, STATUS.LOSS_BUSY, REFRESH_POS, LOSS, LOSS_ERR, LOSS_INTRA and their counters are checked against both.

Every MB of every link frame, as the model decoder reads it from the block's own packets, is checked against the rules: no skip or inter MB reads a row that is invalid in the map at the frame start, or that a report cleared before the MB's decision, no skip or inter MB reads a column whose reference record is older than its own column's current record, no intra luma block uses the left samples that the left rule withholds, and no inter vector exceeds VRANGE. A report whose placement depends on pipeline timing is checked this way only for the MBs that the bound of section "Report queue and timing" covers.

A report around a frame start is placed by the edge that transfers it against the edge h that takes the start-of-frame header with STATUS.FRAME_OPEN and STATUS.BUILD_BUSY low. The cycle that ends at edge h is the one in which the frame-start condition is met, so a report transferred at edge h or later is taken after the verdict, and one transferred at edge h - 1 or earlier with the queue empty is taken against the history from before the frame. The bound from a verdict is checked from the edge that accepts the frame's first sample beat, which the block accepts only after the verdict, so the check covers no MB that the bound leaves out.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - LateSliceReports
     - slice reports 0 to 6 frames late, between frames and at idle points inside a frame, reports older than the history making the next frame intra
   * - ReportPlacement
     - a report naming the next frame swept from edge h - 2 to h + 3, with EVENT.LOSS_ERR exactly on the reports before edge h, reports naming future, JPEG, rejected and too old frames and slices past the frame, and a header report on the current frame
   * - StartCycleBound
     - a report on the last slice of the last link frame transferred at edge h + 1, in the frame-start cycle, with the records following at once and vectors into that slice's row: placed with the new frame as entry 0, no MB whose header beat is accepted 20 cycles after the verdict or later reads the cleared row, and the frame after keeps the widened rows invalid
   * - ConditionCycleReport
     - the same report transferred at edge h, in the cycle in which the frame-start condition is met: placed with the new frame as entry 0, so it clears the row in the live map, and the frame after differs from the model's frame for the report taken before the frame start
   * - LostHeaders
     - lost headers with adaptation every frame and every fourth frame (DR-7), and a header report inside a frame with the default-set slices after it
   * - UnknownSetReports
     - a lost header that carried a new set, then an intra frame made by a size change that does not carry the set and takes the header report inside it, the receiver's reports of the slices on the set that it lacks, and the receiver matching from the next frame, which carries the set again
   * - IntraChains
     - vertical intra chains below a lost slice reported one and two frames late (DR-10)
   * - LastSliceNextFrame
     - a lost last slice reported at three points of the next frame (RR-1)
   * - FullRateReports
     - reports at full rate across frame starts, each start delayed by at most one widening (RR-5)
   * - ReportsBeforeIntra
     - reports on frames before an intra frame and before a size change (RR-4)
   * - HeaderDuringJpeg
     - a lost-header report taken during a JPEG frame (RR-2)
   * - DescriptorChanges
     - rows per slice, vertical range and W changed between frames with reports naming the older frames (RR-3, R2-4), pending rows and the band kept over a JPEG frame and a rejected link frame (R2-2), and a size change
   * - ResetMidRecovery
     - a reset while reports stream and a frame is in flight, and a report in the first cycle after it
   * - DropAndRefreshSmall
     - unreported drops and convergence within ceil(columns / W) + 1 frames for W of 3, 2 and 1 on five columns, the scene panning right and left so that vectors cross the band both ways (DR-6)
   * - BandVectors
     - vectors on both sides of the band and past the frame edge into invalid rows and dirty columns, with every candidate that the column rule forbids missing from the model's MB
   * - ReportBound
     - one report, then bursts of two, three and four at consecutive edges, transferred while the MBs before row 2 are decided and each naming a slice of the previous link frame, with the header beat of the first MB of row 2 accepted exactly 20 (q + 1) cycles after the last report of the burst: no MB whose header beat is accepted at a report's bound or later reads the row that the report cleared, and the frame equals the model's with the reports taken before that MB, because no earlier MB reads those rows
   * - AgeLimit
     - an intra and a predicted link frame aged by 32,771 start-of-frame records of one header beat, each starting a rejected JPEG frame, with reports naming the two frames and the rejected frames next to them one start before each frame reaches an age of 2^15 and at it: a slice report at an age of 2^15 - 1, a frame not yet started at 2^15, and with both entries and the last intra frame at the limit a report older than the history that raises the intra request, so the history does not count as empty, then a rejected frame before the next intra frame
   * - EmptySliceSet
     - a lost header that carried a new set, reported at an idle point of the next frame between two slices emptied by records ahead: the slice emptied before the report names the frame's set, the slice emptied after it and every later slice name the default set, and both empty slices have a length of 0
