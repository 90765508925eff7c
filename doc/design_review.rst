Design review
=============

The architecture was reviewed before design work by reviewers who had not written it, working concrete cases through the plan. A second reading of the plan against the requirements added the cases R2-1 to R2-6. Each finding below gives the failing case in brief, its severity, the fix, and the test or run that covers it. Tests are named as suite and test, and every suite runs under ``make test`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - With three MCUs queued ahead of a slice's last record, the slice's TLAST leaves about 1,500 cycles after that record, and a small slice could wait behind a 40,000-cycle table build.
     - high
     - jv_mbuf holds a slice's last record at the port until the frame header has left, jv_md is idle and jv_sym holds at most one MCU. The whole record is held, because a short record can end on any beat.
     - top_regs: SliceLatency (all-nonzero 4:2:0 MCUs behind a full pipeline, slices of one and two MCUs, worst 764 cycles against 1,200), top_review: SliceLatencyShortLast (the last record of every slice cut short, worst 402 cycles), top_link: LinkSliceLatency (all-nonzero link MBs behind a full pipeline, worst 751 cycles).
   * - DR-2
     - The next frame's records were length-checked against the previous frame's descriptor during a drain, so a format or size change raised false errors.
     - high
     - A start-of-frame header is accepted only after the previous frame has left and the build has finished, and the shadow is loaded before any record of the frame is checked.
     - top_frames: BackToBack (frames switching chroma format and size with no gap between records, no error event, output equal to the model's).
   * - DR-3
     - An inter candidate costed before the previous decision used the wrong predictors, so counted and packed bits differed.
     - medium
     - Link residual DC is coded directly, and context-dependent symbols are recounted after the decision.
     - top_link: CountedBits (SLICE_BITS against the model across decisions that change the vector predictor), LastMbBudget (a budget that the last MB's cost decides), LinkSequences (every packet equal to the model's byte for byte), md_link (per-MB bits, decisions and coefficients against the model).
   * - DR-4
     - With a quantizer entry of 1, link residuals fall outside JPEG's DC and AC categories.
     - high
     - Link frames require every entry to be at least 2, and a frame with an entry of 1 is rejected.
     - top_link: QuantEntryOne (an entry of 1 in either table, rejected with EVENT.REJECT and nothing emitted), ExtremeResiduals (residuals of plus and minus 255 at entries of 2, decoded by the model and equal to it), xfm: the inverse tests (extreme residual blocks, G within 13 bits). JPEG residuals are bounded by the transform and stay inside the categories (xfm suite asserts q fits its width).
   * - DR-5
     - A slice of 69,632 MCUs does not fit DRI's 16-bit field.
     - medium
     - The restart interval is one MCU row, with RSTn after every row, inside slices too.
     - top_frames: Wide4096 (4096-wide frames in every chroma format at one and two MCU rows, libjpeg-turbo and ffmpeg). The full 4096x2176 frame runs in the long suite (make test-long), outside CI.
   * - DR-6
     - One refresh record served two frames, so a column next to the band could read dirty reference data.
     - high
     - Each column keeps its refresh record for the reference frame and for the current frame.
     - top_recovery: BandVectors (vectors next to the band in both directions and past the frame edge, the column rule checked on every MB), DropAndRefreshSmall (W of 1, 2 and 3 on five columns against ceil(columns / W) + 1), band (the records and both rules against the unit's reference over 4,300 frames). The 1920x1080 run (top_recovery_full_frame) is in make test-long.
   * - DR-7
     - A lost header whose set was already replaced left the reference uninvalidated.
     - high
     - A lost header counts as the loss of every slice of its frame.
     - top_recovery: LostHeaders (adaptation every frame and every fourth frame, the default-set slices and the resend byte for byte, the receiver equal to the encoder after recovery).
   * - DR-8
     - A frame cut short by the next start-of-frame record never completed and hung the block.
     - high
     - A start-of-frame record closes the open frame. In JPEG mode the missing MCUs are coded as fill MCUs before EOI, and in the link mode the open slice ends, the remaining slices are emitted empty and their rows are marked invalid.
     - top_frames: CutShort (cuts mid-row and mid-slice in every chroma format, no hang, libjpeg-turbo, output equal to the model's), top_link_err: CutShortLink (link frames cut mid-slice and at a slice boundary, packets equal to the model's, the next frame takes no skip or inter from the invalid rows).
   * - DR-9
     - The fallback bound did not follow the chroma format or the table set, so an admitted budget could be overrun.
     - high
     - F is computed at every frame start for the current and the default set, the frame check uses the larger, and the guard uses the frame's set.
     - top_frames: BudgetLimits (grayscale to 4:2:0 switch at the limit, adapted sets at their limit with the check taking the larger bound, no slice over budget), top_review: RejectedFrameKeepsState (a built set whose bound exceeds the default set's decides the rejection).
   * - DR-10
     - Row invalidation did not follow intra chains below the lost rows.
     - medium
     - Rows widen by the vertical range per elapsed frame and then down to the end of the slice.
     - top_recovery: IntraChains (reports one and two frames late with intra chains below the lost slice), md_link: test_link_loss (rows A and B of reports on entries 0 to 4 against the testbench's reference), the model's own tests of the widening.
   * - DR-11
     - A parity error left a short restart interval and a later slice met the same entry.
     - medium
     - In JPEG mode a parity error pads the open row and ends the frame with EOI, and the default set is current from the next frame. In the link mode a parity error on MB data ends the slice with a well-formed packet, marks its rows invalid, and the slices started afterwards use the default set.
     - top_frames: ParityError, top_review: ParityMidFrame, pack: test_parity_abort, top_link_err: ParityMbData (flipped entries of a luma and the side table in the first and last slice, the slice ends with its length and CRC, later slices name set 0 and never switch back, FRAME_DONE, the next frame keeps off the slice's rows) and ParityLinkHeader (a parity error while the frame header reads code lengths), pack and huff_sets: the per-slice set and the slice's lost rows.
   * - DR-12
     - Budgets that were recomputed and hold: the build at one merge step per cycle, output bandwidth with stuffing, the link average and the intra chain.
     - none
     - none needed
     - huff: build cycles (17,055 for the five tables, 32,795 for five 163-leaf tables, target 40,000), pack: test_throughput (55.9 bits per cycle of stuffed output sustained), intra: the chain time (51 cycles per luma block against 64), top_link: CyclesPerMb (the slowest 16x6-MB link frame's cycles per MB plus BUILD_CYCLES over the 8,160 MBs of a 1920x1080 frame, asserted at most 450). top_link_full_frame asserts the same on a 1920x1080 pair under make test-long.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - After reset or a size change, the first link frame could predict from a frame store that the decoder does not share.
     - high
     - An intra frame is required after reset and after every change of the link frame size, until one is accepted and coded (specification, section "Link mode", subsection "Rules across frames").
     - top_link: IntraRequests (the first link frame after reset and after a size change coded intra, STATUS.INTRA_REQ, not after JPEG frames or a rejected link frame).
   * - R2-2
     - A rejected link frame consumed the pending invalid rows and advanced the refresh records without coding anything.
     - high
     - Rejection is decided first, and pending rows, the forced-intra request and the refresh band change only for an accepted frame (specification, section "Link mode", subsection "Rules across frames").
     - top_link: IntraRequests and BudgetBelowLimit (a rejected link frame leaves STATUS.REF_BUF and STATUS.INTRA_REQ unchanged and writes nothing), md_link: the region-check test (a rejected frame between a frame with marks and the next accepted one keeps the pending rows). The refresh band and the frame history are covered by top_recovery: DescriptorChanges (a JPEG and a rejected link frame between link frames with report rows pending, REFRESH_POS checked after them). The JPEG side is covered by top_review: RejectedFrameKeepsState (the table set and frame numbering after a rejected frame follow the model).
   * - R2-3
     - A record without TLAST swallowed the next record, and every later record then counted as out of order.
     - high
     - jv_mbuf resynchronizes on the header address. Skipped positions become fill MCUs and the record is coded in place (specification, section "Errors").
     - top_frames: RecordErrors (a record with its TLAST removed in every chroma format, output equal to the model's). In the link mode such a record ends its slice instead (specification, section "Errors in the link mode"): top_link_err: ShortAndLongRecords and MisplacedRecords, top_link: LinkRecordErrors.
   * - R2-4
     - A loss report was mapped to rows with the current frame's slice height and vector range instead of the lost frame's.
     - medium
     - Slice height and vertical range are kept for the current and the four previous frames (specification, section "Link mode", subsection "Rules across frames").
     - top_recovery: DescriptorChanges (rows per slice, vertical range and W changed between frames, with reports naming the older frames), md_link: test_link_loss.
   * - R2-5
     - The guard did not reserve the restart markers inside a slice, so a one-slice 4096x2176 frame could overrun by about 542 bytes.
     - high
     - B subtracts 31 bits for every row end of the slice, and U counts only data bits (specification, section "Rate guard").
     - top_review: BudgetManyRows (one slice of every row at the admission limit, detailed and stuffing-heavy content), top_frames: RandomBudgets.
   * - R2-6
     - With adaptation off, a parity error in the kept set truncated every later frame.
     - medium
     - After a parity error the default set is current from the next frame start in both modes until a newly built set replaces it.
     - top_review: ParityAdaptOff.

Review of the recovery plan
---------------------------

The recovery section of the architecture was detailed against the link mode as built and reviewed again by a reviewer who had not written it. The protocol models and the verification of the recovery RTL found the cases V-1 to V-5 after that.

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - The last slice of a frame is lost and reported during the next frame. With the report only in the pending rows, MBs of that frame decided after the report still predict from the concealed rows, and the receiver differs for a second frame.
     - high
     - A report clears the rows that differ in the current reference (rows A) in the live map at once and ORs the rows widened through the current frame (rows B) into the pending rows (specification, section "Recovery", subsections "Widening" and "Report queue and timing").
     - top_recovery: LastSliceNextFrame (the last slice reported at several points of the next frame, the receiver equal from the following frame, no MB decided after the bound reading a cleared row).
   * - RR-2
     - A lost link header reported during a JPEG frame put the JPEG frame's later slices on the default set under a DHT that names another set.
     - medium
     - The lost-header rule applies to link slices only and carries over JPEG frames unchanged.
     - top_recovery: HeaderDuringJpeg (the JPEG frame against the model and libjpeg-turbo, the next link frame resends the set).
   * - RR-3
     - With W = 0 after a run of W > 0, frozen records kept the column and left rules biting at old band edges until the next intra frame.
     - medium
     - A frame with W = 0 applies neither rule and gives every column its own sequence number, and the next frame with W > 0 starts its band at column 0.
     - top_recovery: DescriptorChanges (W from 8 to 0 and back, no MB losing a candidate to the column rule while W = 0), band (W = 0 frames in the random sequences).
   * - RR-4
     - Reports about frames before an intra frame marked rows of a frame that matches the receiver, or forced a second intra frame after a size change.
     - medium
     - The block keeps the age of the last intra frame, and a report naming a frame before it marks no rows and raises no intra request. The lost-header rule still applies.
     - top_recovery: ReportsBeforeIntra (slice and header reports naming frames before an intra frame, one of them made intra by a size change), md_link: test_link_loss.
   * - RR-5
     - A receiver repeating reports every few cycles kept the report queue from draining, and a frame start that waited for the queue never came.
     - medium
     - A report is taken against the frame that is current when its widening starts, and a frame start waits only for a widening in progress, never for the queue.
     - top_recovery: FullRateReports (reports at full rate across several frame starts, the frame start delayed by at most one widening, every report's outcome equal to the model's), the cycle model of make model.
   * - V-1
     - A receiver cannot rebuild the refresh records, because it does not see the band, so it cannot know which intra MBs lack their left samples, and its intra prediction differs from the encoder's.
     - high
     - Every link frame header carries the left map of its frame, one bit per MB column, and the receiver takes left availability from it alone (specification, section "Packets").
     - top_link: RefreshBandMaps (bands of 1, 2, 3 and 8 columns and a W = 0 frame, every header byte for byte against the model), top_recovery (every header's map against the testbench's own left rule, the receiver decoding from the map), band (the map against the unit's reference), pack: test_link_left_map.
   * - V-2
     - A report arriving in the frame-start cycle waits for the verdict, about 25 cycles later, so the first bound, counted from the transfer, could not hold (cycle model).
     - medium
     - The bound counts from the verdict for a report that arrives between a frame-start cycle and its verdict.
     - top_recovery: StartCycleBound (a report in the frame-start cycle, every MB whose header beat is accepted 20 cycles after the first sample beat or later avoiding the cleared rows), the cycle model of make model.
   * - V-3
     - The outcome of a report transferred in the cycle in which the frame-start condition is met was not stated (cycle model).
     - low
     - Such a report is taken after the frame's verdict, against the new frame when it is an accepted link frame.
     - top_recovery: ConditionCycleReport (placed with the new frame as entry 0), ReportPlacement (reports swept across the frame start), the cycle model of make model.
   * - V-4
     - After a lost header that carried a new set, an intra frame made by a size change codes its slices with that set, and the header report names a frame before the intra frame, so only the lost-header rule follows and the receiver cannot decode the intra frame (message model).
     - medium
     - A receiver conceals and reports as lost every slice on a set that it does not hold (specification, section "Recovery", subsection "Lost-header rule").
     - top_recovery: UnknownSetReports (a lost header with a new set, an intra frame by a size change, recovery through the receiver's slice reports), the message model of make model.
   * - V-5
     - Reports transferred each at the edge that ends the previous widening keep a widening in progress in every cycle, so a frame start that waits for the widening is held off indefinitely.
     - medium
     - One cycle without a take follows every widening, so a frame start waits for at most one widening.
     - md_link: test_link_loss (the window rule at a frame start), top_recovery: FullRateReports.

