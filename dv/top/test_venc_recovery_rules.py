"""Recovery rules at the ports: the report bound while MBs are decided, the age limit of the frame history, and
the table set of a slice emitted empty under the lost-header rule."""

import copy

import pyuvm
from cocotb.triggers import RisingEdge

from venc_agents import cycles_now
from venc_env import EVENT_NAMES, regs
from venc_link import mb_grid
from venc_recovery import (
    AGE_LIMIT,
    VERDICT_BOUND,
    SceneTest,
    header_report,
    row_readers,
    slice_report,
)
from test_venc_corner import offer_record_beat
from jv_model import records


@pyuvm.test()
class ReportBound(SceneTest):
    """Reports with 0 to 3 reports ahead of them, transferred back to back while the MBs before them are still
    decided, and the header beat of the next record accepted exactly at the bound of the last one.

    The reports name slices of the previous link frame, so each clears the row of its slice in the live map.
    Rows 0 and 1 read only themselves and none of those rows, so the frame's packets do not depend on where before
    the bound the block takes the reports, and the model takes them before the first MB of row 2, the MB whose
    header beat is accepted at the bound. That MB reads the row of the last report.
    """

    watchdog_cycles = 2_000_000
    log_headers = True
    width, height = 48, 96
    first_row = 2

    def still_spec(self):
        return self.vector_spec(lambda x, y: (0, 0))

    async def burst_frame(self, ahead, label):
        dut = self.dut
        columns, rows = mb_grid(self.width, self.height)
        spec = self.still_spec()
        await self.program_link(spec)
        await self.check_ref_buf(label)
        await self.rec.idle()
        first_header = len(self.header_log.headers)

        # the last report clears the first row that the held MB reads, each earlier one a row further down
        previous = self.rules.frame_num
        cleared = [self.first_row + ahead - index for index in range(ahead + 1)]
        reports = [slice_report(previous, row) for row in cleared]
        position = self.first_row * columns
        quiet = copy.deepcopy(self.encoder).encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records)
        for row in cleared:
            readers = row_readers(quiet, row, rows)
            assert readers, f"{label}: without the reports no MB reads row {row}, so the test shows nothing"
            early = [(x, y) for x, y in readers if y * columns + x < position]
            assert not early, f"{label}: MBs {early} before the held MB read row {row}"
        assert (0, self.first_row) in row_readers(quiet, self.first_row, rows), \
            f"{label}: without the reports the held MB does not read row {self.first_row}"
        schedule = [(position, report) for report in reports]
        self.link_model.schedule = schedule
        plan = self.plan_frame(spec, label, None)
        self.logger.info(f"{label}: frame {plan.result.frame_num}, starting at cycle {cycles_now()}")

        # the records up to the held MB flow, the reports follow the last of their beats
        stream = records.beat_stream(spec.records)
        split = sum(len(record.beats) for record in spec.records[:position])
        self.rec.send_beats(stream[:split])
        await self.rec.idle()
        await RisingEdge(dut.clk)
        edges = await self.port.stream(reports)
        written = len(self.store.bursts) - plan.bursts_before
        bound = edges[-1] + VERDICT_BOUND * (ahead + 1)
        accepted = await offer_record_beat(dut, bound, *stream[split])
        assert accepted == bound, f"{label}: header of MB {position} taken at {accepted}, offered at {bound}"
        self.rec.send_beats(stream[split + 1:])
        self.logger.info(f"{label}: reports at edges {edges}, header of MB {position} at {accepted}, "
                         f"{written // 2} MBs written by the last report")
        assert written < 2 * position, f"{label}: every MB before the held one was written before the reports"
        await self.finish_link(plan.result, plan.first, label)

        headers = [edge for edge, *_ in self.header_log.headers[first_header:first_header + columns * rows]]
        assert headers[position] == bound, f"{label}: header edges {headers}"
        timing = {index: ("edge", edge + VERDICT_BOUND * (index + 1)) for index, edge in enumerate(edges)}
        band = self.frame_started(spec, plan.result, schedule, timing)
        for (_, outcome), row in zip(plan.result.loss_outcomes, cleared):
            assert outcome.kind == "slice" and outcome.entry == 1 and list(outcome.cleared_rows) == [row], \
                f"{label}: report on slice {row} placed as {outcome.kind} on entry {outcome.entry} clearing rows " \
                f"{list(outcome.cleared_rows)}"
        for index, row in enumerate(cleared):
            covered = [(x, y) for x, y in row_readers(quiet, row, rows) if headers[y * columns + x] >= timing[index][1]]
            assert covered, f"{label}: no MB covered by the bound of report {index} reads row {row} without it"
        for row in cleared:
            assert not row_readers(plan.result, row, rows), f"{label}: the model reads the cleared row {row}"
        status = await self.status()
        await self.close_frame(plan, status)
        self.after_frame(spec, plan, band, first_header, (), label)
        await self.check_loss(label)

    async def still_frame(self, label):
        await self.recovery_frame(self.still_spec(), label)
        await self.check_loss(label)

    async def body(self):
        await self.start(quality=70, pauses="random", seed=330)
        self.scene_at(self.width, self.height, pan=(1, 1), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.frame("predicted frame")
        for ahead in range(4):
            # the held header must meet an idle record input, so only the other ports pause
            self.backpressure(("random", "bursty", "toggle", "random")[ahead], seed=331 + ahead)
            self.rec.set_gaps("none")
            await self.burst_frame(ahead, f"{ahead} reports ahead")
            await self.still_frame(f"{ahead} reports ahead: the frame after")


@pyuvm.test()
class AgeLimit(SceneTest):
    """Two link frames, the first an intra frame, aged by start-of-frame records of a rejected JPEG frame until
    the intra frame, then both frames, reach an age of 2^15.

    Reports name the two frames and the rejected frames next to them one start before each limit and at it. An
    entry that has reached the limit is absent, so the rejected frame after the link frames is older than the
    history and raises the intra request, and the history does not count as empty. Once a new link frame has
    entered the history, a rejected frame just before it lies before that frame's intra frame.
    """

    watchdog_cycles = 1_500_000

    async def rejected_starts(self, count, label):
        """count start-of-frame records of one header beat each, back to back, each starting a rejected frame."""
        desc = {"mode": regs.MODE_JPEG, "chroma": records.CHROMA_420, "adapt": 0, "qbank": 0, "width": 0,
                "height": 16, "rows_per_slice": 1, "budget": 0xFFFFFFFF}
        await self.apb.write(regs.CTRL, regs.ctrl(regs.MODE_JPEG, records.CHROMA_420))
        await self.apb.write(regs.SIZE, regs.size(0, 16))
        await self.apb.write(regs.SLICE, 1)
        await self.apb.write(regs.BUDGET, 0xFFFFFFFF)
        await self.rec.idle()
        # pause generators cost a coroutine step every cycle, and the stream runs for a million cycles
        self.no_backpressure()
        sof = records.Record(0, 0, True, [records.header_beat(0, 0, True)], 0)
        banks = copy.deepcopy(self.qt)
        for _ in range(count):
            result = self.encoder.encode_frame(desc, banks, [sof])
            assert result.rejected, f"{label}: the model accepts a frame of width 0"
            for name in EVENT_NAMES:
                low, high = result.event_range(name)
                self.counts[name][0] += low
                self.counts[name][1] += high
            self.rules.start_other()

        dut = self.dut
        start = cycles_now()
        await RisingEdge(dut.clk)
        dut.rec_tdata.value = sof.beats[0]
        dut.rec_tlast.value = 1
        dut.rec_tvalid.value = 1
        taken = 0
        while taken < count:
            await RisingEdge(dut.clk)
            if dut.rec_tready.value == 1:
                taken += 1
        dut.rec_tvalid.value = 0
        dut.rec_tlast.value = 0
        await self.wait_quiet()
        self.logger.info(f"{label}: {count} frame starts in {cycles_now() - start} cycles")
        number = await self.read_reg(regs.FRAME_NUM)
        assert number == self.rules.frame_num == self.encoder.frame_num, \
            f"{label}: FRAME_NUM {number}, rules {self.rules.frame_num}, model {self.encoder.frame_num}"
        await self.check_loss(label)

    async def placed(self, report, kind, label):
        outcomes = await self.report_between([report], label)
        assert outcomes[0].kind == kind, f"{label}: the rules place {report} as {outcomes[0].kind}, not {kind}"
        await self.check_loss(label)
        return outcomes[0]

    async def body(self):
        await self.start(quality=70, pauses="random", seed=340)
        self.scene_at(48, 32, rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        intra = self.rules.frame_num
        _, outcome = await self.frame("predicted frame")
        assert not outcome.result.intra_frame
        predicted = self.rules.frame_num

        # one start before the intra frame reaches the limit
        await self.rejected_starts(AGE_LIMIT - 2, "up to one start before the limit")
        entry = await self.placed(slice_report(intra, 1), "slice", "the intra frame at an age of 2^15 - 1")
        assert entry.entry == 1, f"the intra frame is entry {entry.entry}"
        await self.placed(slice_report(predicted + 1, 0), "not_link", "the first rejected frame")

        # the intra frame at the limit, the predicted frame one start before it
        await self.rejected_starts(1, "the intra frame at the limit")
        await self.placed(slice_report(intra, 0), "future", "the intra frame at an age of 2^15")
        entry = await self.placed(slice_report(predicted, 1), "slice", "the predicted frame at an age of 2^15 - 1")
        assert entry.entry == 0, f"the predicted frame is entry {entry.entry}"
        await self.placed(slice_report(predicted + 1, 1), "not_link", "the first rejected frame, one start later")

        # every entry and the last intra frame at the limit
        await self.rejected_starts(1, "both link frames at the limit")
        outcome = await self.placed(slice_report(predicted + 1, 0), "older", "a frame after two absent entries")
        assert outcome.intra and outcome.clear_map
        await self.placed(slice_report(predicted, 0), "future", "the predicted frame at an age of 2^15")
        outcome = await self.placed(header_report(self.rules.frame_num), "older", "the last rejected frame's header")
        assert outcome.lost_header
        await self.rejected_starts(3, "past the limit")
        await self.placed(slice_report(predicted + 4, 1), "older", "a frame after two entries past the limit")

        self.backpressure("random", seed=341)
        spec, outcome = await self.frame("link frame after the reports")
        header = self.bs.packets[outcome.first].data
        assert outcome.result.intra_frame and header[140] == 1, \
            "the link frame after reports older than the history is not intra or does not carry the code lengths"
        await self.placed(slice_report(self.rules.frame_num - 1, 0), "older_before_intra",
                          "the rejected frame before the new intra frame")
        await self.placed(slice_report(self.rules.frame_num, 1), "slice", "the new intra frame")
        spec, outcome = await self.frame("link frame after the new intra frame")
        assert not outcome.result.intra_frame, "a report before the last intra frame raised the intra request"


@pyuvm.test()
class EmptySliceSet(SceneTest):
    """A lost frame header that carried a new set, reported at an idle point inside the next frame, whose damaged
    records end slices early and leave slices empty on both sides of the report.

    Slice 1 is emptied by a record ahead before the report and keeps the frame's set. Slice 3 is emptied by a
    record ahead after the report, so the block passes its first position under the lost-header rule, and its
    header must name the default set, as must every later slice. Slice 2 took its set at its first MB before the
    report.
    """

    watchdog_cycles = 2_000_000

    async def body(self):
        await self.start(quality=75, pauses="random", seed=350)
        width, height = 48, 96
        columns, rows = mb_grid(width, height)
        self.scene_at(width, height, pan=(1, -1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame that is counted", adapt=1)
        lossy = self.rules.next_frame
        await self.frame("frame on a new set, its header lost", drops=["header"], adapt=1)
        frame_set = self.encoder.set_id
        assert frame_set, "the frame with the lost header is on the default set"
        assert self.reception.reports() == [header_report(lossy)], self.reception.reports()

        label = "header report between the two empty slices"
        spec = self.next_spec()
        good = spec.records
        # MBs 0 and 1, ahead to MB 6 and 7, then after the report ahead to MB 12 and on to the end
        spec.records = [good[index] for index in (0, 1, 6, 7, 12, 13, 14, 15, 16, 17)]
        outcome = await self.recovery_frame(spec, label, mid=(8, [header_report(lossy)]), sent=4)
        await self.check_loss(label)
        result = outcome.result
        shapes = [(item.kind, item.coded) for item in result.slices]
        expected = [("ended", 2), ("empty", 0), ("ended", 2), ("empty", 0), ("whole", 3), ("whole", 3)]
        assert shapes == expected, f"{label}: the model's slices {shapes}, expected {expected}"
        assert [item.kind for _, item in result.loss_outcomes] == ["header"], result.loss_outcomes
        packets = self.bs.packets[outcome.first + 1:outcome.first + 1 + rows]
        sets = [packet.data[7] for packet in packets]
        assert sets == [frame_set] * 3 + [0] * 3, f"{label}: slice sets {sets}, expected {[frame_set] * 3 + [0] * 3}"
        for index in (1, 3):
            length = int.from_bytes(packets[index].data[-8:-4], "big")
            assert length == 0, f"{label}: slice {index} is emitted with {length} data bytes"

        spec, outcome = await self.frame("frame after the header report")
        header = self.bs.packets[outcome.first].data
        assert outcome.result.intra_frame and header[139] == frame_set and header[140] == 1, \
            f"the frame after the header report is intra {outcome.result.intra_frame} on set {header[139]} with " \
            f"length flag {header[140]}"
        sets = [packet.data[7] for packet in self.bs.packets[outcome.first + 1:outcome.first + 1 + rows]]
        assert sets == [frame_set] * rows, f"slice sets {sets} after the rule has ended"
        self.must_match(spec, "frame after the header report")
