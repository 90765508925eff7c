"""Recovery through jv_venc: loss reports, the lost-header rule and the refresh band, against the model, the
rules of the specification and a receiver behind a lossy link."""

import copy
import math

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from venc_agents import cycles_now
from venc_env import FrameSpec, regs
from venc_link import (
    RESP_SLVERR,
    prediction_rows,
    LinkSpec,
    link_admission_limit,
    link_fallback_bound,
    mb_grid,
    moved_source,
)
from venc_recovery import (
    REFRESH_POS,
    VERDICT_BOUND,
    WIDEN_CYCLES,
    SceneTest,
    header_report,
    no_older,
    prediction_columns,
    row_readers,
    slice_report,
)
from test_venc_corner import offer_loss, offer_record_beat
from jv_model import huffman, link, records

SKIP, INTER, INTRA = link.MB_SKIP, link.MB_INTER, link.MB_INTRA


@pyuvm.test()
class LateSliceReports(SceneTest):
    """Slice drops reported 0 to 6 frames late, between frames and at idle points inside a frame.

    The receiver must match the encoder's reconstruction from the first frame that starts after the report.
    Reports 5 and 6 frames late are older than the history and make the next frame intra.
    """

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=200)
        # every MB moves, so a lost slice shows at the receiver
        self.scene_at(48, 32, pan=(2, 1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
        columns, rows = mb_grid(48, 32)
        await self.frame("intra frame")
        differed = 0
        for delay in range(7):
            self.backpressure(("random", "bursty", "toggle")[delay % 3], seed=210 + delay)
            lost_slice = self.rng.randrange(rows)
            label = f"delay {delay}"
            lossy = self.rules.next_frame
            report = slice_report(lossy, lost_slice)
            if delay == 0:
                # reported inside its own frame, once the next slice's first MB is decided
                position = min(columns * (lost_slice + 1) + 1, columns * rows - 1)
                spec, _ = await self.frame(f"{label}: slice {lost_slice} lost and reported in its frame",
                                           drops=[lost_slice], mid=(position, [report]))
                differed += self.receiver_difference(spec) is not None
            else:
                spec, _ = await self.frame(f"{label}: slice {lost_slice} lost", drops=[lost_slice])
                differed += self.receiver_difference(spec) is not None
                assert self.reception.reports() == [report], \
                    f"{label}: the receiver would send {self.reception.reports()}, expected {report}"
                for later in range(1, delay + 1):
                    inside = later == delay and delay % 2
                    mid = (columns * rows // 2, [report]) if inside else None
                    await self.frame(f"{label}: frame {later} after the loss", mid=mid)
                if not delay % 2:
                    outcomes = await self.report_between([report], label)
                    older = delay >= 5
                    assert outcomes[0].intra == older, f"{label}: outcome {outcomes[0].kind}"
                    await self.check_loss(f"{label}: report")
            spec, outcome = await self.frame(f"{label}: first frame after the report")
            self.must_match(spec, f"{label}: first frame after the report")
            if delay >= 5:
                assert outcome.result.intra_frame, f"{label}: a report older than the history made no intra frame"
            if delay in (0, 3):
                spec, _ = await self.frame(f"{label}: second frame after the report")
                self.must_match(spec, f"{label}: second frame after the report")
        self.logger.info(f"{self.region_checked} MBs checked against the region rules, the receiver differed after "
                         f"{differed} of 7 losses")
        # a lost slice of still MBs conceals exactly, so not every loss shows
        assert differed >= 4, f"the receiver differed after only {differed} of 7 losses, so the test shows little"


@pyuvm.test()
class ReportPlacement(SceneTest):
    """Reports in the frame-start cycle and around it, naming the current frame, a future frame, a frame older
    than the history, a JPEG frame, a rejected frame, and a slice past the frame."""

    watchdog_cycles = 4_000_000
    log_headers = True

    async def sweep_start(self, frame_of, offset, label, points=("start", "verdict")):
        """The next frame's start-of-frame header taken at edge h, so that its frame-start cycle ends at edge h + 1,
        and a report on slice 1 that completes at edge h + 1 + offset.

        The model codes the frame once for each point at which the block may take the report; the returned
        models map each point to (encoder after the frame, result), and the encoder stays at the first point.
        Returns the report's edge less h, the report, the spec, the plan, the models and the frame's first
        header in the header log.
        """
        dut = self.dut
        # the first MB keeps to row 0, so only MBs that the bound covers can read row 1
        spec = self.next_spec(vectors={(0, 0): (0, 0)})
        await self.program_link(spec)
        await self.check_ref_buf(label)
        await self.rec.idle()
        first_header = len(self.header_log.headers)
        report = slice_report(frame_of(self.encoder.next_frame_num), 1)
        models = {}
        start = copy.deepcopy(self.encoder)
        for point in points[1:]:
            self.encoder = copy.deepcopy(start)
            models[point] = (self.encoder, self.link_model.encode(self, spec, reports=[(point, report)]))
        self.encoder = start
        self.link_model.schedule = [(points[0], report)]
        plan = self.plan_frame(spec, label, None)
        models[points[0]] = (self.encoder, plan.result)
        for point, (_, result) in models.items():
            assert result.packets == plan.result.packets, \
                f"{label}: the model's packets depend on whether the report is taken at {points[0]} or {point}"
        stream = records.beat_stream(spec.records)
        header_edge = cycles_now() + 12
        loss = cocotb.start_soon(offer_loss(dut, header_edge + 1 + offset, frame=report.frame,
                                            slice_index=report.slice_index))
        accepted = await offer_record_beat(dut, header_edge, stream[0][0], stream[0][1])
        assert accepted == header_edge, f"{label}: header taken at {accepted}, offered at {header_edge}"
        self.rec.send_beats(stream[1:])
        edge = await loss
        return edge - header_edge, report, spec, plan, models, first_header

    async def body(self):
        await self.start(quality=70, pauses="random", seed=220)
        self.scene_at(48, 48, pan=(1, 1), rows_per_slice=1, vrange=(16, 16))
        columns, rows = mb_grid(48, 48)
        await self.frame("intra frame")
        await self.frame("predicted frame")

        # a report naming the frame about to start, moved across its frame-start cycle
        seen = {}
        self.backpressure("none", seed=0)
        # each frame of the sweep also checks the rows that the previous one's report left pending
        for offset in (-3, -2, -1, 0, 1, 2):
            label = f"report at {offset:+d} from the frame-start cycle"
            relative, report, spec, plan, models, first_header = await self.sweep_start(lambda frame: frame, offset,
                                                                                       label)
            await self.finish_link(plan.result, plan.first, label)
            status = await self.status()
            error = bool(await self.read_reg(regs.EVENT) & regs.event_mask("LOSS_ERR"))
            # the header is taken in the cycle in which the frame-start condition is met, which ends at edge h
            if relative <= -1:
                assert error, f"{label}: a report {-relative} edges before the header, taken against the history " \
                    "before the frame, must raise LOSS_ERR for a frame not yet started"
            else:
                assert not error, f"{label}: a report completing in the cycle that takes the start-of-frame header " \
                    "or later is taken after the verdict, names the new frame and must not raise LOSS_ERR"
            seen[relative] = error
            point = "start" if relative <= -1 else "verdict"
            self.encoder, plan.result = models[point]
            band = self.frame_started(spec, plan.result, [(point, report)])
            await self.close_frame(plan, status)
            self.after_frame(spec, plan, band, first_header, (), label)
            await self.check_loss(label)
        self.logger.info(f"LOSS_ERR by report edge less header edge: {sorted(seen.items())}")
        assert any(key <= -1 for key in seen) and any(key >= 1 for key in seen), \
            f"the sweep missed a side of the frame start: {sorted(seen)}"

        # a report naming the current frame, in the frame-start cycle of the next, is taken against the new frame
        label = "report on the current frame in the frame-start cycle"
        samples = len(self.header_log.sof_samples)
        relative, report, spec, plan, models, first_header = await self.sweep_start(
            lambda frame: frame - 1, 0, label, points=("verdict",))
        assert relative == 1, f"{label}: the report came {relative} edges after the header"
        await self.finish_link(plan.result, plan.first, label)
        band = self.frame_started(spec, plan.result, [("verdict", report)],
                                  {0: ("edge", self.header_log.sof_samples[samples] + VERDICT_BOUND)})
        assert plan.result.loss_outcomes[0][1].entry == 1, plan.result.loss_outcomes
        status = await self.status()
        await self.close_frame(plan, status)
        self.after_frame(spec, plan, band, first_header, (), label)
        await self.check_loss(label)
        await self.frame(f"{label}: the frame after")

        # reports between frames
        self.backpressure("random", seed=221)
        current = self.rules.frame_num
        cases = [
            ("a future frame", slice_report(current + 1, 0), "future"),
            ("half the number space ahead", slice_report(current + 32768, 0), "future"),
            ("a slice past the frame", slice_report(current, rows), "past_frame"),
            ("the largest slice index", slice_report(current, 511), "past_frame"),
            ("the current frame", slice_report(current, 2), "slice"),
        ]
        for name, report, kind in cases:
            outcomes = await self.report_between([report], name)
            assert outcomes[0].kind == kind, f"{name}: the rules give {outcomes[0].kind}"
            await self.check_loss(name)
        spec, outcome = await self.frame("frame after the reports between frames")

        await self.jpeg_between("JPEG frame")
        jpeg_number = self.rules.frame_num
        limit = link_admission_limit(48, 48, 1, link_fallback_bound(huffman.DEFAULT_SET))
        await self.frame("rejected link frame", budget=limit - 1)
        rejected_number = self.rules.frame_num
        await self.frame("frame after the rejection")
        for name, report in (("the JPEG frame", slice_report(jpeg_number, 0)),
                             ("the JPEG frame's header", header_report(jpeg_number)),
                             ("the rejected frame", slice_report(rejected_number, 1))):
            outcomes = await self.report_between([report], name)
            assert outcomes[0].kind == "not_link", f"{name}: the rules give {outcomes[0].kind}"
            await self.check_loss(name)
        for count in range(3):
            await self.frame(f"frame {count} to fill the history")
        oldest = self.rules.history[-1].frame
        outcomes = await self.report_between([slice_report(oldest - 1, 0)], "a frame older than the history")
        assert outcomes[0].kind == "older", f"older report: {outcomes[0].kind}"
        await self.check_loss("a report older than the history")
        spec, outcome = await self.frame("frame after the old report")
        assert outcome.result.intra_frame, "a report older than the history made no intra frame"
        outcomes = await self.report_between([slice_report(self.rules.frame_num - 32767, 0)],
                                             "a report 32767 frames back")
        assert outcomes[0].kind == "older_before_intra", outcomes[0].kind
        await self.check_loss("a report 32767 frames back")
        outcomes = await self.report_between([header_report(self.rules.frame_num)], "the current frame's header")
        assert outcomes[0].intra and outcomes[0].lost_header and not outcomes[0].clear_map
        await self.check_loss("the current frame's header")
        spec, outcome = await self.frame("frame after the header report")
        assert outcome.result.intra_frame and outcome.result.lengths_carried, \
            "after a lost current header the next frame must be intra and carry the code lengths"


class StartCycleTest(SceneTest):
    """A report on the last slice of the last accepted link frame, transferred at a chosen edge around the next
    frame's start (specification, section "Recovery", subsection "Report queue and timing").

    The frame's MBs in the rows below row 0 read the last row by vector or skip, and row 0 cannot reach it within
    the vertical range, so no MB decision depends on when within the verdict window the report is taken. Taken
    after the verdict, the report clears the last row in the live map and makes the last two rows pending. Taken
    before the frame start, it would only make the last row pending, so the frame after tells the two sides apart.
    """

    watchdog_cycles = 3_000_000
    log_headers = True
    width, height = 48, 48

    def toward_last_row(self):
        rows = mb_grid(self.width, self.height)[1]
        return self.vector_spec(lambda x, y: (0, 16 if y == rows - 2 else 0))

    async def report_at(self, relative, label):
        """The start-of-frame header taken at edge h and the report transferred at edge h + relative."""
        dut = self.dut
        columns, rows = mb_grid(self.width, self.height)
        spec = self.toward_last_row()
        await self.program_link(spec)
        await self.check_ref_buf(label)
        await self.rec.idle()
        first_header = len(self.header_log.headers)
        samples = len(self.header_log.sof_samples)
        report = slice_report(self.rules.frame_num, rows - 1)

        quiet = copy.deepcopy(self.encoder).encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records)
        assert row_readers(quiet, rows - 1, rows), \
            f"{label}: without the report no MB reads row {rows - 1}, so the test shows nothing"
        before = copy.deepcopy(self.encoder)
        before_result = before.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records,
                                            reports=[("start", report)])
        later = copy.deepcopy(self.encoder).encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records,
                                                         reports=[(1, report)])
        self.link_model.schedule = [("verdict", report)]
        plan = self.plan_frame(spec, label, None)
        assert later.packets == plan.result.packets, \
            f"{label}: the first MB's decision depends on when the report is taken"
        assert not row_readers(plan.result, rows - 1, rows), f"{label}: the model reads the cleared row"

        status = await self.status()
        assert not status & (regs.STATUS_FRAME_OPEN | regs.STATUS_BUILD_BUSY), \
            f"{label}: STATUS 0x{status:08x} before the header, so the header would not meet the frame-start condition"
        stream = records.beat_stream(spec.records)
        header_edge = cycles_now() + 12
        loss = cocotb.start_soon(offer_loss(dut, header_edge + relative, frame=report.frame,
                                            slice_index=report.slice_index))
        accepted = await offer_record_beat(dut, header_edge, stream[0][0], stream[0][1])
        assert accepted == header_edge, f"{label}: header taken at {accepted}, offered at {header_edge}"
        self.rec.send_beats(stream[1:])
        edge = await loss
        assert edge == header_edge + relative, \
            f"{label}: report transferred at edge {edge}, offered for {header_edge + relative}"
        await self.finish_link(plan.result, plan.first, label)

        # the first sample beat is accepted only after the verdict, so its edge stands in for the verdict's
        verdict = self.header_log.sof_samples[samples]
        band = self.frame_started(spec, plan.result, [("verdict", report)], {0: ("edge", verdict + VERDICT_BOUND)})
        outcome = plan.result.loss_outcomes[0][1]
        assert outcome.kind == "slice" and outcome.entry == 1, \
            f"{label}: the report is placed as {outcome.kind} on entry {outcome.entry}, expected a slice on entry 1"
        status = await self.status()
        await self.close_frame(plan, status)
        self.after_frame(spec, plan, band, first_header, (), label)
        await self.check_loss(label)
        covered = [edge for edge, *_ in self.header_log.headers[first_header:]][:columns * rows]
        assert sum(edge >= verdict + VERDICT_BOUND for edge in covered) >= columns * (rows - 1), \
            f"{label}: the bound covers too few MBs, header edges {covered}, verdict by edge {verdict}"

        # the frame after: the rows made pending tell the two sides of the frame start apart
        still = {(x, y): (0, 0) for y in range(rows) for x in range(columns)}
        reference = self.reference_for(LinkSpec(self.width, self.height, None))
        after_spec = LinkSpec(self.width, self.height, moved_source(reference, still, self.np_rng, noise=1),
                              layout=self.layout, rows_per_slice=1, vrange=(16, 16), lambda_=64, vectors=still)
        self.build_records(after_spec)
        assert before_result.packets == plan.result.packets, \
            f"{label}: the frame's packets depend on the side of the frame start"
        other = before.encode_frame(after_spec.desc(), copy.deepcopy(self.qt), after_spec.records)
        after = await self.recovery_frame(after_spec, f"{label}: the frame after")
        await self.check_loss(f"{label}: the frame after")
        seen = [(packet.tuser, bytes(packet.data)) for packet in self.bs.packets[after.first:after.first + 1 + rows]]
        assert seen != [(tuser, bytes(data)) for tuser, data in other.packets], \
            f"{label}: the frame after is the same with the report taken before the frame start"


@pyuvm.test()
class StartCycleBound(StartCycleTest):
    """A report in the frame-start cycle of a link frame whose records follow at once: taken after the verdict
    against the new frame, and seen by every MB whose header beat is accepted 20 cycles after the verdict or
    later."""

    async def body(self):
        await self.start(quality=70, pauses="none", seed=225)
        self.no_backpressure()
        self.scene_at(self.width, self.height, pan=(1, 1), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.frame("predicted frame")
        for number in range(2):
            await self.report_at(1, f"report in the frame-start cycle, frame {number}")


@pyuvm.test()
class ConditionCycleReport(StartCycleTest):
    """A report completing in the cycle in which the start-of-frame header is taken with STATUS.FRAME_OPEN low,
    which meets the frame-start condition: placed after the verdict with the new frame as entry 0, so it clears
    rows in the live map rather than marking its slice pending."""

    async def body(self):
        await self.start(quality=70, pauses="none", seed=226)
        self.no_backpressure()
        self.scene_at(self.width, self.height, pan=(1, 1), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.frame("predicted frame")
        await self.report_at(0, "report in the cycle in which the condition is met")


@pyuvm.test()
class UnknownSetReports(SceneTest):
    """A lost header that carried a new set, then an intra frame made by a size change whose header does not
    carry the set, recovered through the receiver's reports of the slices on the set that it lacks.

    The header report arrives inside the intra frame, names a frame before the last intra frame and only starts
    the lost-header rule, so the slices decided before it stay on the new set and the receiver conceals them.
    """

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=285)
        self.scene_at(64, 48, pan=(1, 1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame that is counted", adapt=1)
        lossy = self.rules.next_frame
        await self.frame("frame on a new set, its header lost", drops=["header"], adapt=1)
        new_set = self.encoder.set_id
        assert new_set, "the frame with the lost header is on the default set"
        lost = self.reception.reports()
        assert lost == [header_report(lossy)], f"the receiver would send {lost}"

        self.scene_at(80, 48, pan=(1, 1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
        columns, rows = mb_grid(80, 48)
        spec, outcome = await self.frame("intra frame by a size change", mid=(columns + 1, lost))
        result = outcome.result
        assert result.intra_frame, "the size change made no intra frame"
        assert self.bs.packets[outcome.first].data[140] == 0, "the intra frame carries the code lengths"
        sets = [packet.data[7] for packet in self.bs.packets[outcome.first + 1:outcome.first + 1 + rows]]
        assert sets == [new_set, new_set, 0], f"slice sets {sets}: slice 2 starts after the header report"
        assert [item.kind for _, item in result.loss_outcomes] == ["header_before_intra"], result.loss_outcomes
        assert not self.encoder.intra_request, "a header report before the intra frame raised the intra request"
        assert self.reception.unknown == [0, 1] and not self.reception.lost, \
            f"the receiver conceals slices {self.reception.unknown} for their set and lost {self.reception.lost}"
        assert not self.reception.reports(), "the receiver reports slices that arrived"
        self.must_differ(spec, "intra frame by a size change")

        reports = self.reception.reports(unknown=True)
        assert reports == [slice_report(self.rules.frame_num, 0), slice_report(self.rules.frame_num, 1)], reports
        outcomes = await self.report_between(reports, "slice reports on the set that the receiver lacks")
        assert [item.kind for item in outcomes] == ["slice", "slice"] and all(item.entry == 0 for item in outcomes)
        await self.check_loss("slice reports on the set that the receiver lacks")
        spec, outcome = await self.frame("frame after the slice reports")
        header = self.bs.packets[outcome.first].data
        assert not outcome.result.intra_frame, "the slice reports raised the intra request"
        assert header[139] == new_set and header[140] == 1, \
            f"the frame after the rule carries set {header[139]} with length flag {header[140]}"
        self.must_match(spec, "frame after the slice reports")
        spec, outcome = await self.frame("second frame after the slice reports")
        self.must_match(spec, "second frame after the slice reports")


@pyuvm.test()
class LostHeaders(SceneTest):
    """Lost frame headers with adaptation every frame and every fourth frame (DR-7).

    The report makes the next frame intra with the code lengths carried, byte for byte against the model, and
    the receiver matches from that frame on. A report at an idle point inside a frame puts the slices that start
    after it on the default set.
    """

    watchdog_cycles = 5_000_000

    async def body(self):
        await self.start(quality=75, pauses="random", seed=230)
        for every, pauses in ((1, "random"), (4, "bursty")):
            self.backpressure(pauses, seed=231 + every)
            self.scene_at(48, 48, pan=(1, -1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
            # a table build takes about 37,000 cycles, so few frames adapt
            for count in range(2):
                await self.frame(f"every {every}: frame {count}", adapt=int(count % every == 0))
            lossy = self.rules.next_frame
            spec, outcome = await self.frame(f"every {every}: header lost", drops=["header"], adapt=int(every == 1))
            self.must_differ(spec, f"every {every}: header lost")
            spec, outcome = await self.frame(f"every {every}: frame after the lost header", adapt=int(every == 1))
            outcomes = await self.report_between([header_report(lossy)], f"every {every}: header report")
            assert outcomes[0].kind == "header" and outcomes[0].intra, outcomes[0].kind
            await self.check_loss(f"every {every}: header report")
            spec, outcome = await self.frame(f"every {every}: first frame after the report", adapt=int(every == 1))
            header = self.bs.packets[outcome.first].data
            assert header[140] == 1, f"every {every}: the frame after a lost-header report does not carry lengths"
            assert outcome.result.intra_frame
            self.must_match(spec, f"every {every}: first frame after the report")
            spec, outcome = await self.frame(f"every {every}: second frame after the report")
            self.must_match(spec, f"every {every}: second frame after the report")

        # a header report at an idle point inside a frame: the slices started after it use the default set
        columns, rows = mb_grid(48, 48)
        lossy = self.rules.next_frame
        await self.frame("frame on a new set, its header lost", drops=["header"], adapt=1)
        frame_set = self.encoder.set_id
        assert frame_set, "the frame with the lost header is on the default set"
        spec, outcome = await self.frame("header report inside a frame", mid=(columns + 1, [header_report(lossy)]))
        sets = [packet.data[7] for packet in self.bs.packets[outcome.first + 1:outcome.first + 1 + rows]]
        assert sets == [frame_set, frame_set, 0], f"slice sets {sets}: slice 2 starts after the report"
        kinds = {decision.type_name for decision in outcome.result.decisions[columns + 1:]}
        assert not kinds & {"skip", "inter"}, f"MBs after a lost-header report predict from the reference: {kinds}"
        spec, outcome = await self.frame("frame after the header report inside a frame")
        assert outcome.result.intra_frame and self.bs.packets[outcome.first].data[140] == 1
        self.must_match(spec, "frame after the header report inside a frame")


@pyuvm.test()
class IntraChains(SceneTest):
    """Vertical intra chains below a lost slice, reported one and two frames late (DR-10).

    Two-row slices and a vertical range of one MB row: the MBs below the lost rows read them by vector or carry
    them down by vertical intra prediction to the end of their slice, and the receiver must match from the frame
    after the report.
    """

    watchdog_cycles = 4_000_000

    def chain_spec(self, lost_rows):
        """Row below the lost rows inter from them, rows under it vertical stripes."""
        width, height = 48, 96
        columns, rows = mb_grid(width, height)
        reference = self.reference_for(LinkSpec(width, height, None))
        vectors = {(x, y): (0, 0) for y in range(rows) for x in range(columns)}
        below = max(lost_rows) + 1
        for x in range(columns):
            vectors[(x, below)] = (0, -16)
        planes = moved_source(reference, vectors, self.np_rng, noise=1)
        for x in range(columns):
            for y in range(below + 1, rows):
                column = planes["Y"][16 * below + 15, 16 * x:16 * x + 16]
                planes["Y"][16 * y:16 * y + 16, 16 * x:16 * x + 16] = column
        spec = LinkSpec(width, height, planes, layout=self.layout, rows_per_slice=2, vrange=(16, 16), lambda_=64,
                        vectors=vectors)
        self.build_records(spec)
        return spec

    async def body(self):
        await self.start(quality=80, pauses="random", seed=240)
        self.scene_at(48, 96, pan=(0, 0), rows_per_slice=2, vrange=(16, 16))
        for delay in (1, 2):
            self.backpressure(("random", "bursty")[delay - 1], seed=241 + delay)
            await self.frame(f"delay {delay}: frame before the loss")
            lossy = self.rules.next_frame
            spec, _ = await self.frame(f"delay {delay}: slice 1 lost", drops=[1])
            for later in range(delay):
                spec = self.chain_spec([2, 3])
                outcome = await self.recovery_frame(spec, f"delay {delay}: chain frame {later}")
                await self.check_loss(f"delay {delay}: chain frame {later}")
                kinds = [(decision.y, decision.type_name, decision.modes) for decision in outcome.result.decisions]
                chained = [kind for kind in kinds if kind[0] >= 5 and kind[1] == "intra" and 2 in (kind[2] or ())]
                assert chained, f"delay {delay}: no vertical intra MB below the lost rows: {kinds}"
            outcomes = await self.report_between([slice_report(lossy, 1)], f"delay {delay}: report")
            widened = outcomes[0].pending
            assert max(widened) == 5 if delay == 1 else max(widened) >= 5, \
                f"delay {delay}: pending rows {widened} do not reach the end of the chain's slice"
            await self.check_loss(f"delay {delay}: report")
            spec, _ = await self.frame(f"delay {delay}: first frame after the report")
            self.must_match(spec, f"delay {delay}: first frame after the report")
            spec, _ = await self.frame(f"delay {delay}: second frame after the report")
            self.must_match(spec, f"delay {delay}: second frame after the report")


@pyuvm.test()
class LastSliceNextFrame(SceneTest):
    """The last slice lost and reported in the next frame at several points of it (RR-1).

    Each report is sent at an idle point, so the frame is compared byte for byte with the model applying the
    report at the same MB. The receiver matches from the frame after, and no MB decided after the report reads a
    row that it cleared.
    """

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=250)
        self.scene_at(64, 64, pan=(1, 2), rows_per_slice=1, vrange=(32, 32))
        columns, rows = mb_grid(64, 64)
        await self.frame("intra frame")
        for number, position in enumerate((1, columns * 2, columns * rows - 1)):
            self.backpressure(("random", "bursty", "toggle")[number], seed=251 + number)
            lossy = self.rules.next_frame
            spec, _ = await self.frame(f"point {position}: last slice lost", drops=[rows - 1])
            self.must_differ(spec, f"point {position}: last slice lost")
            spec, outcome = await self.frame(f"point {position}: report inside the next frame",
                                             mid=(position, [slice_report(lossy, rows - 1)]))
            spec, _ = await self.frame(f"point {position}: frame after the report")
            self.must_match(spec, f"point {position}: frame after the report")


@pyuvm.test()
class FullRateReports(SceneTest):
    """Reports at full rate across several frame starts (RR-5).

    With a vertical range of 0 and one row per slice the rows of each report do not depend on which frame is
    current when it is taken, so every frame is compared byte for byte. Each frame start may be delayed by at
    most one widening against the same frame start without reports.
    """

    watchdog_cycles = 4_000_000
    log_headers = True

    async def start_delay(self, spec, label, reports=()):
        """One frame, with the reports streaming from before its start until its header packet is out; returns the
        cycles from the start-of-frame offer to the first sample beat taken.

        The rules and the model take every report before the frame, and again after its verdict for the next
        frame: the rows are the same either way, and reports keep coming after the verdict.
        """
        first_header = len(self.header_log.headers)
        samples = len(self.header_log.sof_samples)
        offers = len(self.header_log.sof_offered)
        await self.program_link(spec)
        await self.rec.idle()
        for report in reports:
            self.take_between(report, label)
        plan = self.plan_frame(spec, label, None)
        band = self.frame_started(spec, plan.result)
        stop = [False]
        sent = [0]

        async def keep_sending():
            while not stop[0]:
                await self.port.stream([reports[sent[0] % len(reports)]])
                sent[0] += 1

        stream = None
        if reports:
            stream = cocotb.start_soon(keep_sending())
            await ClockCycles(self.dut.clk, 60)
        self.rec.send_beats(records.beat_stream(spec.records))
        if stream is not None:
            await self.bs.wait_packets(plan.first + 1)
            stop[0] = True
            await stream
            await self.wait_loss_idle(label)
            repeated = sent[0] - len(reports)
            self.rules.counts["LOSS"] += repeated
            self.encoder.recovery.counts["LOSS"] += repeated
            self.between_events["LOSS"] += repeated
            entry = self.rules.history[1]
            for report in reports:
                first, last = entry.slice_span(report.slice_index)
                rows = range(first, last + 1)
                self.rules.pending.update(rows)
                link.mark_rows(self.encoder, rows)
                self.later_pending.update(rows)
        await self.finish_link(plan.result, plan.first, label)
        status = await self.status()
        await self.close_frame(plan, status)
        self.after_frame(spec, plan, band, first_header, (), label)
        await self.check_loss(label)
        return self.header_log.sof_samples[samples] - self.header_log.sof_offered[offers]

    async def body(self):
        await self.start(quality=70, pauses="none", seed=260)
        self.no_backpressure()
        self.scene_at(64, 48, pan=(0, 0), fresh=0, rows_per_slice=1, vrange=(16, 0))
        await self.frame("intra frame")
        baseline = await self.start_delay(self.next_spec(), "frame without reports")
        worst = 0
        for number in range(3):
            previous = self.rules.frame_num
            reports = [slice_report(previous, 1), slice_report(previous, 2)]
            delay = await self.start_delay(self.next_spec(), f"frame {number} with reports at full rate", reports)
            self.logger.info(f"frame {number}: frame start {delay} cycles after the offer, {baseline} without reports")
            worst = max(worst, delay - baseline)
            assert delay <= baseline + WIDEN_CYCLES, \
                f"frame {number}: frame start {delay} cycles after the offer, {baseline} without reports"
            spec, _ = await self.frame(f"frame {number}: next frame")
        self.metric("recovery_frame_start_delay_by_reports", worst, "cycles", WIDEN_CYCLES, "<=")


@pyuvm.test()
class ReportsBeforeIntra(SceneTest):
    """Slice and header reports naming frames before an intra frame, one of them made intra by a size change
    (RR-4): no rows marked, no intra request, and the lost-header rule still applied."""

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=270)
        self.scene_at(64, 48, rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.frame("predicted frame")
        lossy = self.rules.next_frame
        await self.frame("frame that loses its header and slice 1", drops=["header", 1])
        outcomes = await self.report_between([header_report(lossy)], "header report")
        assert outcomes[0].intra
        await self.check_loss("header report")
        spec, outcome = await self.frame("intra frame after the header report")
        assert outcome.result.intra_frame
        outcomes = await self.report_between([slice_report(lossy, 1), header_report(lossy)],
                                             "slice and header reports before the intra frame")
        assert [item.kind for item in outcomes] == ["slice_before_intra",
                                                    "header_before_intra"], outcomes
        await self.check_loss("reports before the intra frame")
        spec, outcome = await self.frame("frame after the late reports")
        assert not outcome.result.intra_frame, "a report before the last intra frame raised the intra request"
        assert self.bs.packets[outcome.first].data[140] == 1, "the lost-header rule did not resend the lengths"
        self.must_match(spec, "frame after the late reports")

        # an intra frame by a size change
        lossy = self.rules.next_frame
        await self.frame("frame whose slice 0 is lost", drops=[0])
        self.scene_at(80, 48, rows_per_slice=1, vrange=(16, 16))
        spec, outcome = await self.frame("intra frame by a size change")
        assert outcome.result.intra_frame
        outcomes = await self.report_between([slice_report(lossy, 0), header_report(lossy)],
                                             "reports on the frame before the size change")
        assert [item.kind for item in outcomes] == ["slice_before_intra",
                                                    "header_before_intra"], outcomes
        await self.check_loss("reports before the size change")
        spec, outcome = await self.frame("frame after the size change")
        assert not outcome.result.intra_frame, "a report before a size change forced a second intra frame"
        self.must_match(spec, "frame after the size change")


@pyuvm.test()
class HeaderDuringJpeg(SceneTest):
    """A lost link header reported during a JPEG frame between link frames (RR-2).

    The JPEG frame, which installs a built set, is compared byte for byte with the model as every JPEG frame,
    and the next link frame is intra and resends the current set.
    """

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=70, pauses="bursty", seed=280)
        self.scene_at(64, 48, rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.jpeg_between("JPEG frame that is counted", adapt=1)
        lossy = self.rules.next_frame
        # the lost header carries the set that this frame installs, and no later frame replaces it
        await self.frame("link frame whose header is lost", drops=["header"], adapt=1)
        jpeg = FrameSpec(32, 16, 1, rows_per_slice=1, adapt=0, content="random", rng=self.np_rng,
                         qtables=self.banks[0])
        report = header_report(lossy)
        result, first = await self.run_frame(jpeg, label="JPEG frame with a report", wait=False,
                                             reports=[("verdict", report)])
        self.rules.start_other()
        await self.bs.wait_packets(first + 1)
        await RisingEdge(self.dut.clk)
        await self.port.send(report)
        outcome = self.rules.place(report)
        assert outcome.kind == "header" and outcome.entry == 0, outcome
        self.compare_scheduled(result, [outcome], "JPEG frame with a report")
        self.intra_pending = True
        await self.finish_frame(result, first)
        await self.wait_loss_idle("JPEG frame with a report")
        await self.check_loss("JPEG frame with the report")
        spec, frame_outcome = await self.frame("link frame after the JPEG frame")
        header = self.bs.packets[frame_outcome.first].data
        assert frame_outcome.result.intra_frame and header[140] == 1, \
            "the link frame after the report is not intra or does not resend the set"
        self.must_match(spec, "link frame after the JPEG frame")


@pyuvm.test()
class DescriptorChanges(SceneTest):
    """Rows per slice, vertical range and W changed between frames with reports naming the older frames, W from
    8 to 0 and back (RR-3), a size change, and JPEG and rejected frames between link frames with reports."""

    watchdog_cycles = 6_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=290)
        width, height = 160, 32
        columns, rows = mb_grid(width, height)
        self.scene_at(width, height, pan=(2, 0), rows_per_slice=1, vrange=(16, 16), refresh=8)
        await self.frame("intra frame")
        for count in range(2):
            await self.frame(f"refresh frame {count}")
            await self.check_refresh_pos(f"refresh frame {count}")

        # W = 0: every column refreshed, no column rule, records frozen in steps
        stepped = 0
        for count in range(2):
            spec, outcome = await self.frame(f"W 0 frame {count}", refresh=0)
            for decision in outcome.result.decisions:
                assert decision.skip_ok == bool(outcome.result.ref_valid[decision.y]), \
                    f"W 0 frame {count}: MB ({decision.x}, {decision.y}) skip check {decision.skip_ok} with row " \
                    f"{decision.y} valid {outcome.result.ref_valid[decision.y]}"
                stepped += int(decision.mb_type in (SKIP, INTER) and decision.x % 8 == 0 and decision.x)
            await self.check_refresh_pos(f"W 0 frame {count}")
        assert stepped, "no skip or inter MB in the columns at the old band steps while W was 0"
        spec, outcome = await self.frame("W 8 again", refresh=8)
        assert self.rules.current.first == 0
        await self.check_refresh_pos("W 8 again")

        # rows per slice and vertical range change, reports name the older frames
        lossy = self.rules.next_frame
        await self.frame("two rows per slice, slice 0 lost", drops=[0], rows_per_slice=2, vrange=(16, 32))
        await self.frame("one row per slice", rows_per_slice=1, vrange=(16, 0))
        outcomes = await self.report_between([slice_report(lossy, 0)], "report on the frame of two-row slices")
        assert outcomes[0].kind == "slice" and outcomes[0].entry == 1, outcomes[0]
        await self.check_loss("report on the frame of two-row slices")

        # the rows stay pending over a JPEG frame and a rejected link frame
        await self.jpeg_between("JPEG frame with rows pending")
        limit = link_admission_limit(width, height, 3, link_fallback_bound(huffman.DEFAULT_SET))
        await self.frame("rejected frame with rows pending", budget=limit - 1, rows_per_slice=3)
        await self.check_refresh_pos("rejected frame with rows pending")
        spec, _ = await self.frame("frame after the report", rows_per_slice=1, vrange=(16, 16))
        self.must_match(spec, "frame after the report")

        # a report pending over a size change
        lossy = self.rules.next_frame
        await self.frame("slice 1 lost", drops=[1])
        outcomes = await self.report_between([slice_report(lossy, 1)], "report before the size change")
        self.scene_at(96, 48, pan=(1, 0), rows_per_slice=1, vrange=(16, 16), refresh=4)
        spec, outcome = await self.frame("size change")
        assert outcome.result.intra_frame
        self.must_match(spec, "size change")
        await self.frame("after the size change")
        await self.check_refresh_pos("after the size change")

    async def check_refresh_pos(self, label):
        value = await self.read_reg(REFRESH_POS)
        assert value == self.encoder.refresh_pos, f"{label}: REFRESH_POS 0x{value:03x}, model " \
            f"0x{self.encoder.refresh_pos:03x}"
        band = self.rules.current
        assert bool(value >> 8 & 1) == band.rules, f"{label}: REFRESH_POS.BAND {value >> 8 & 1}"
        if band.rules:
            first = value & regs.REFRESH_POS_FIRST_MASK
            assert first == band.first, f"{label}: REFRESH_POS.FIRST {first}, expected {band.first}"


@pyuvm.test()
class ResetMidRecovery(SceneTest):
    """A reset while reports stream and a frame is in flight, then a report in the first cycle after reset."""

    watchdog_cycles = 3_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=300)
        self.scene_at(64, 48, rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.frame("predicted frame")
        spec = self.next_spec()
        await self.program_link(spec)
        plan = self.plan_frame(spec, "frame cut by reset", None)
        self.rec.send_beats(records.beat_stream(spec.records))
        frame = self.rules.frame_num
        streaming = cocotb.start_soon(self.port.stream([slice_report(frame, index % 3) for index in range(200)]))
        while len(self.store.bursts) < plan.bursts_before + 6:
            await ClockCycles(self.dut.clk, 5)
        streaming.cancel()
        self.port.idle()

        # reset, with a report waiting on the port from the first cycle after it
        await self.reset(cycles=4, wait_init=False)
        self.port.drive(slice_report(0, 0))
        release = self.reset_release
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.loss_ready.value == 1:
                break
        taken = cycles_now()
        self.port.idle()
        edge = taken - release
        self.scoreboard.flush()
        self.store.flush()
        self.fresh_model()
        assert edge == regs.FIRST_TRANSFER_EDGE, f"first report transfer at edge {edge}, " \
            f"expected {regs.FIRST_TRANSFER_EDGE}"
        outcome = self.take_between(slice_report(0, 0), "report after reset")
        assert outcome.kind == "empty"
        await self.apb.read(regs.STATUS)
        await self.wait_loss_idle("report after reset")
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt(self.banks)
        await self.check_loss("report in the first cycle after reset")
        self.scene_at(64, 48, rows_per_slice=1, vrange=(16, 16))
        spec, outcome = await self.frame("first frame after reset")
        assert outcome.result.intra_frame
        outcomes = await self.report_between([slice_report(5, 0)], "report naming a frame from before the reset")
        assert outcomes[0].kind == "future", outcomes[0].kind
        await self.check_loss("report naming a frame from before the reset")
        await self.frame("second frame after reset")


class DropAndRefresh(SceneTest):
    """Random slice drops with no report, then frames until the receiver matches the encoder's reconstruction,
    against ceil(columns / W) + 1."""

    SIZES = ()
    drop_frames = 3

    async def converge(self, width, height, refresh, label, rows_per_slice=1, pan=(3, 1)):
        columns, rows = mb_grid(width, height)
        target = math.ceil(columns / refresh) + 1
        self.scene_at(width, height, pan=pan, fresh=1, rows_per_slice=rows_per_slice, vrange=(16, 16),
                      refresh=refresh)
        await self.frame(f"{label}: intra frame")
        slices = -(-rows // rows_per_slice)
        differed = False
        for count in range(self.drop_frames):
            drops = sorted(self.rng.sample(range(slices), 1 + self.rng.randrange(2)))
            spec, _ = await self.frame(f"{label}: drop frame {count}, slices {drops} lost", drops=drops)
            differed |= self.receiver_difference(spec) is not None
        assert differed, f"{label}: no drop made the receiver differ"
        for count in range(1, target + 1):
            spec, _ = await self.frame(f"{label}: frame {count} after the last drop")
            if self.receiver_difference(spec) is None:
                self.logger.info(f"{label}: the receiver matches {count} frames after the last drop, target {target}")
                self.metric(f"refresh_frames_{label.replace(' ', '_')}", count, "frames", target, "<=")
                return count
        raise AssertionError(f"{label}: the receiver still differs {target} frames after the last drop: "
                             f"{self.receiver_difference(spec)}")


@pyuvm.test()
class DropAndRefreshSmall(DropAndRefresh):
    """Drop and refresh on 80x32 frames for W of 1, 2 and 3, the last two not dividing the five columns (DR-6 with
    the vectors of a panning scene on both sides of the band, the scene panning right for W of 3 and 1 and left
    for W of 2)."""

    watchdog_cycles = 8_000_000
    drop_frames = 2

    async def body(self):
        await self.start(quality=70, pauses="random", seed=310)
        for number, (refresh, pan) in enumerate(((3, (3, 1)), (2, (-3, 1)), (1, (3, -1)))):
            self.backpressure(("random", "bursty", "random")[number], seed=311 + number)
            await self.converge(80, 32, refresh, f"80x32 W {refresh}", pan=pan)


@pyuvm.test()
class BandVectors(SceneTest):
    """Vectors next to the refresh band in both directions (DR-6), and past the frame edge into invalid rows and
    dirty columns; every candidate that the column rule forbids must be missing from the model's MB."""

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=75, pauses="random", seed=320)
        width, height = 96, 48
        columns, rows = mb_grid(width, height)
        self.scene_at(width, height, pan=(0, 0), fresh=0, rows_per_slice=1, vrange=(64, 32), refresh=2)
        await self.frame("intra frame")
        await self.frame("refresh frame with row 2 lost by a write error", drops=[1], extra={"AXI_ERR": 1},
                         write_errors={(0, 2, "luma"): RESP_SLVERR})
        forbidden = 0
        for count in range(4):
            vectors = {}
            for y in range(rows):
                for x in range(columns):
                    reach = (-20, 20, -40, 40, 0)[(x + y + count) % 5]
                    vectors[(x, y)] = (reach, (-20, 0, 20)[(x + count) % 3] if x in (0, columns - 1) else 0)
            reference = self.reference_for(LinkSpec(width, height, None))
            planes = moved_source(reference, vectors, self.np_rng, noise=1)
            spec = LinkSpec(width, height, planes, layout=self.layout, rows_per_slice=1, vrange=(64, 32),
                            refresh=2, lambda_=64, vectors=vectors)
            self.build_records(spec)
            outcome = await self.recovery_frame(spec, f"vector frame {count}", drops=[count % rows])
            await self.check_loss(f"vector frame {count}")
            frame_band = self.rules.current
            for decision in outcome.result.decisions:
                x = decision.x
                read = prediction_columns(x, decision.mv[0], columns)
                allowed = all(no_older(frame_band.r_ref[column], frame_band.r_cur[x]) for column in read)
                rows_ok = all(outcome.result.ref_valid[row] for row in prediction_rows(decision.y, decision.mv[1], rows))
                if not allowed and rows_ok:
                    assert link.MB_INTER not in decision.costs and not decision.inter_ok, \
                        f"vector frame {count}: MB ({x}, {decision.y}) may be inter reading columns {read}"
                    forbidden += 1
        assert forbidden, "no MB had a vector into a column that the column rule forbids"
        self.logger.info(f"{forbidden} inter candidates removed by the column rule")
