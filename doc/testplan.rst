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
   * - pack
     - seven tests
     - header bytes per chroma format, random streams with backpressure, rates, a stuffed 0xFF before a marker, parity aborts, libjpeg-turbo decode, reset mid-frame
   * - top_regs
     - RegisterAccess, LossReports, ReferencePortIdle, ResetFirstAccess, ResetMidTraffic, SliceLatency, Throughput
     - registers and interrupts, the first transfer at edge 259, resets in mid-traffic, the DR-1 latency, cycles per MCU and build cycles
   * - top_frames
     - RandomFrames, MotionJpeg, BackToBack, Wide4096, StuffedStraddle, RandomBudgets, BudgetLimits, RecordErrors, CutShort, ParityError
     - every chroma format and size class, adaptation on and off, DR-2, DR-5, DR-8, DR-9, DR-11, budgets and record errors
   * - top_review
     - ParityMidFrame420, ParityMidFrameGray, ParityAdaptOff, BudgetManyRows, BudgetShortLastSlice, RejectedFrameKeepsState, SliceLatencyShortLast, CutShortThenSofAhead
     - the cases of the second design review and the latency of short last records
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
     - LinkSequences, VectorsPastEdges, FallbackFromFirstMb, BudgetBelowLimit, QuantEntryOne, IntraRequests, LinkSliceLatency, CountedBits, CyclesPerMb, ExtremeResiduals, LastMbBudget, WriteErrors, LinkRecordErrors, ResetMidLinkFrame, FrameDoneTiming, HeaderOnlyRecords, VectorExtremes, SetsFromJpegFrames, RejectionsKeepState
     - link sequences of three sizes with panning, still and fresh content and pauses on every port, every MB type and intra mode decided, vectors past every frame edge and beyond VRANGE, a budget at the frame-start limit that makes every MB a fallback and one below it that is rejected, an entry of 1 in either table of the frame's bank, intra frames after reset and after a size change but not after JPEG frames or a rejected frame, the DR-1 latency with all-nonzero MBs, SLICE_BITS across changing vector predictors, cycles per MB, residuals of plus and minus 255 at entries of 2, a budget that the last MB's cost decides, write error responses, record errors, a reset with writes outstanding, FRAME_DONE after the later of the last beat and the last write response, header-only records at slice and frame ends, in an ended slice and after the last position, vector differences of plus and minus 510 and vectors at and past VRANGE with equal-cost ties, reference addresses above 2^36, table sets installed by JPEG frames between link frames with the admission limit on the larger fallback bound, and invalid rows kept over eight rejected link frames and a JPEG frame
   * - top_link_err
     - AxiWriteErrors, RegionEdges, ShortAndLongRecords, MisplacedRecords, CutShortLink, ParityMbData, ParityLinkHeader, HeaderOnlyInEndedSlice, ResetMidLinkTraffic
     - SLVERR and DECERR on luma and chroma tiles with AXI_ERR, its counter and irq_o, stray responses, vectors past every edge and corner and of 16 rows and more against invalid rows at and off the edges, clamped vectors that must stay allowed, short and overlong records at the first, a middle and the last MB of a slice and the last MB of the frame, records ahead across none, one and two slice boundaries, behind and outside the frame, frames cut short mid-slice and at a slice boundary, parity errors on luma look-ups in the first slice and side look-ups in the last, a parity error while the frame header reads the code lengths, header-only records among the rest of an ended slice, at the first MB of the next slice and as the last record of the frame, and resets with AW, W or B pending while records are accepted and the output is held, with the first transfer on every port after each reset
   * - top_recovery
     - LateSliceReports, ReportPlacement, LostHeaders, IntraChains, LastSliceNextFrame, FullRateReports, ReportsBeforeIntra, HeaderDuringJpeg, DescriptorChanges, ResetMidRecovery, DropAndRefreshSmall, BandVectors
     - slice losses reported 0 to 6 frames late, between frames and at idle points inside a frame, reports swept across the frame-start cycle and naming future, JPEG, rejected and too old frames and slices past the frame, lost headers with adaptation every frame and every fourth frame and a header report inside a frame with the default-set slices after it (DR-7), intra chains below a lost slice (DR-10), last-slice losses reported at three points of the next frame (RR-1), reports at full rate across frame starts against the start delay without reports (RR-5), reports on frames before an intra frame and before a size change (RR-4), a lost-header report during a JPEG frame (RR-2), rows per slice, vertical range and W changed between frames with W from 8 to 0 and back (RR-3), a reset while reports stream and a report in the first cycle after it, drop and refresh for W of 1, 2 and 3 on five columns, and vectors on both sides of the band and past the frame edge (DR-6)
   * - top_full_frame
     - FullFrame4096
     - a 4096x2176 frame against the model, libjpeg-turbo and ffmpeg, under ``make test-long`` outside CI
   * - top_link_full_frame
     - FullFrameLinkPair
     - an intra and a predicted 1920x1080 link frame with adaptation, checked like every link frame, and the average cycles per MB including the table build against 450 (DR-12), under ``make test-long`` outside CI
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

M015 and M018 were drawn before the script skipped checks. They sit in an assertion of jv_xfm and in the Kraft sum check of jv_huff_build, so the assertion that contains the fault is what fails.

M026 changes the reset value of the flag in jv_intra_line that marks the line above as read. The flag is read only while the block engine is out of idle, and the engine leaves idle only at an MB start, which also clears the flag, so no test can see the fault. eqy starts its partitions from any state and cannot prove an equivalence that holds only from reset, so M026 is waived. dv/mutants/eqy/jv_intra_line_reset.sby proves from reset, by k-induction, that a copy of the mutated flag kept beside jv_intra equals the product's flag whenever the engine is out of idle (``sby -f jv_intra_line_reset.sby`` in that folder). ``make mutants`` accepts at most two waived mutants.

The last full run of the table, with the link mode integrated, gave these results.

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

Formal and coverage
-------------------

``make formal`` runs SymbiYosys on three harnesses in formal/. The packer harness proves by bounded model checking to depth 16 that no payload bit is lost or invented (no_bit_lost_a), that a byte group never ends on 0xFF, and the packer's own assertions. The builder harness proves to depth 20, which holds one whole build, that the first codes follow the recurrence, that every length's last code fits its length and that count and base match a wide reference, which together make the code set prefix-free. The rate guard harness drives jv_md_guard with frames of up to three MCU columns and two MCU rows, any budget, code lengths of up to 16 bits in both table sets, and packer reports of D anywhere between the counted bits and their allowance. It checks the frame-start verdict, FB_BOUND, the lengths and fill cost handed to the bit counter and every MCU decision against a reference written from section "Rate guard" of the specification. The first frame starts in the cycle after reset. The check task allows any timing of results, reports and commits and proves to depth 40, which holds the frame-start check and the first MCU. The prove task takes every result and commit as early as the guard allows and proves to depth 48, which holds the first three MCUs of a slice, the third decided on a reported D. Both show that each decision equals the specification's, that U + c + (n - 1) F <= B holds for the chosen cost, and that B - U < n F never occurs in an admitted frame, so the fallback is never forced. The cover task reaches a rejected frame, fill, abort and fallback MCUs, a second slice, and coded and fallback MCUs from the third of a slice on within depth 48. Larger frames, MCUs past the third of a slice, a second frame after an accepted one and a reset during operation are left to simulation. The region harness proves by k-induction at depth 4 that jv_md_refmap allows skip and inter exactly when every MB row that the clamped prediction reads is valid, for up to 136 rows, any vertical vector, marks from all three sources in every cycle and resets at any time, and that the map and pending rows follow the rebuild rule of section "Reference map and region checks" of the specification. The link budget harness drives jv_md_decide with jv_md_frame for frames of up to three MB columns and three rows, both table sets free, any region-check results and candidate bit counts up to their bound, and proves by k-induction at depth 4 that every committed MB keeps U + b + (n - 1) F within BUDGET - 135, that SLICE_BITS equals U and that each slice keeps one set. Both checkers are bound into md_link and every top-level suite, so their properties also run as concurrent assertions in simulation. Each harness also runs under ``make test`` as a formal suite, with random legal inputs and its assumptions checked as assertions. ``make coverage`` merges Verilator's line and branch coverage of the suites top_regs, top_frames, top_review, top_cover, top_link and top_link_err, applies the exclusions of dv/coverage_exclusions.txt, each with its reason, and fails below 90% of lines or branches, when an exclusion matches no point, when a line-range exclusion matches a point that ran, or when a listed suite is missing. It also refuses a function in rtl/ that returns before its last statement, because Verilator 5.052 does not count the lines of such a function. Both run outside CI, and ``make gatesim`` runs the synthesized netlist from unknown state in Icarus: every control output must be known from reset on, and a one-MCU grayscale frame and a link pair of 2 x 2 MBs, an intra frame and a predicted frame with skip, inter and intra MBs, must match the model, the pair with its reference writes.

Link-mode rules without a top-level test
----------------------------------------

These rules of the specification are built and have no test at the ports: the reference map at 136 MB rows, which the region proof covers, SLICE.ROWS above the MB rows of a frame at the admission limit, LAMBDA near 65535, the guard state of a slice that follows an early end under a tight budget, and a fallback chosen by cost while the guard allowed intra. The wrap of the table-set identifier runs in huff_sets only.

Recovery
--------

The recovery tests in top_recovery check every link frame as above and add the following. The link between the bitstream output and a receiver, the model's LinkReceiver, loses chosen slice and header packets, and the receiver conceals a lost slice with the co-located MBs of its reference. The refresh band is not in the stream, so the receiver takes the left availability of each column from the model. Where a test requires it, the receiver's picture must equal the frame store's from the first frame that starts after a report, or within ceil(columns / W) + 1 frames of the last unreported drop.

Each report goes through the testbench's own implementation of the rules of the specification, section "Recovery" (history, placement, widening, lost-header rule, map and refresh records), and through the model, and the two outcomes must agree. The model takes each report at the point where the block took it: between frames, or at an idle point inside a frame, where the record input is held until the pipeline has drained and the rest of the frame follows once STATUS.LOSS_BUSY reads 0. Frames are then compared byte for byte. STATUS.LOST_HDR, STATUS.INTRA_REQ, STATUS.LOSS_BUSY, REFRESH_POS, LOSS, LOSS_ERR, LOSS_INTRA and their counters are checked against both.

Every MB of every link frame, as the model decoder reads it from the block's own packets, is checked against the rules: no skip or inter MB reads a row that is invalid in the map at the frame start, or that a report cleared before the MB's decision, no skip or inter MB reads a column whose reference record is older than its own column's current record, no intra luma block uses the left samples that the left rule withholds, and no inter vector exceeds VRANGE. A report whose placement depends on pipeline timing is checked this way only for the MBs that the bound of section "Report queue and timing" covers.

A report completing in the cycle in which a start-of-frame header is taken, with the block idle, is accepted on either side of the frame start, and the test reads which side from EVENT.LOSS_ERR. The specification does not say which it is.
