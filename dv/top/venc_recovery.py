"""Recovery in the link suites: the rules of loss reports and the refresh band, the lossy link and its receiver,
the report port, and the per-MB region assertion."""

import copy
from collections import Counter
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from venc_agents import cycles_now, value_of
from venc_env import FrameSpec, regs
from venc_link import (
    MAP_ROWS,
    LinkModel,
    LinkOutcome,
    LinkScene,
    LinkSpec,
    LinkTest,
    check_link_packets,
    first_plane_difference,
    layout_for,
    link_banks,
    mb_grid,
    moved_source,
    prediction_rows,
)
from jv_model import link, link_decoder, link_receiver, records
from jv_model.recovery import LossReport

REFRESH_POS = regs.REFRESH_POS
STATUS_LOST_HDR = regs.STATUS_LOST_HDR
STATUS_LOSS_BUSY = regs.STATUS_LOSS_BUSY
LOSS_EVENTS = ("LOSS", "LOSS_ERR", "LOSS_INTRA")

HISTORY_LENGTH = 5
AGE_LIMIT = 1 << 15
FRAME_MODULO = 1 << 16
SEQUENCE_MODULO = 1 << 10
WIDEN_CYCLES = 16
# report bound of 20 (q + 1) cycles with no report ahead
VERDICT_BOUND = 20
MAX_COLUMNS = 256

MB_SKIP, MB_INTER, MB_INTRA = link.MB_SKIP, link.MB_INTER, link.MB_INTRA


def no_older(a, b):
    """Refresh record a is no older than b, across counter wrap."""
    return (a - b) % SEQUENCE_MODULO < SEQUENCE_MODULO // 2


def prediction_columns(mb_x, mv_x, columns):
    """MB columns that the clamped luma prediction of an MB reads (specification, "Refresh band")."""
    left = int(np.clip(16 * mb_x + mv_x, 0, 16 * columns - 1)) // 16
    right = int(np.clip(16 * mb_x + 15 + mv_x, 0, 16 * columns - 1)) // 16
    return list(range(left, right + 1))


def slice_report(frame, slice_index):
    return LossReport(frame & 0xFFFF, slice_index, False)


def header_report(frame):
    return LossReport(frame & 0xFFFF, 0, True)


# the rules of the specification, section "Recovery", kept apart from the model

@dataclass
class HistoryEntry:
    frame: int
    age: int
    rows: int
    slice_rows: int
    vrange: int
    intra: bool

    def slice_span(self, index):
        first = index * self.slice_rows
        return first, min(first + self.slice_rows - 1, self.rows - 1)


@dataclass
class ReportOutcome:
    """What one report does: rows cleared in the live map (A) and made pending (B), and its other effects."""

    report: LossReport
    kind: str
    entry: int | None = None
    cleared: tuple = ()
    pending: tuple = ()
    intra: bool = False
    clear_map: bool = False
    lost_header: bool = False
    error: bool = False


@dataclass
class FrameBand:
    """The refresh state that an accepted link frame is coded with."""

    frame: int
    columns: int
    rows: int
    intra: bool
    rules: bool
    band: tuple
    first: int
    r_ref: list
    r_cur: list
    start_valid: list
    clears: list = field(default_factory=list)

    def left_open(self):
        """Per column, whether intra may use the samples of the MB to the left."""
        return [x > 0 and (not self.rules or no_older(self.r_cur[x - 1], self.r_cur[x])) for x in range(self.columns)]


class RecoveryRules:
    """Frame history, report placement, widening, lost-header rule, reference map and refresh records,
    written from the specification, section "Recovery", as an independent check of the block and the model."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.next_frame = 0
        self.frame_num = 0
        self.history = []
        self.last_intra_age = None
        self.intra_request = True
        self.live_valid = [False] * MAP_ROWS
        self.pending = set()
        self.lost_header = False
        self.size = None
        self.sequence = 0
        self.r_ref = [0] * MAX_COLUMNS
        self.r_cur = [0] * MAX_COLUMNS
        self.band_kind = None
        self.band_first = 0
        self.band_width = 0
        self.counts = Counter()
        self.current = None

    # frame starts

    def _start(self):
        self.frame_num = self.next_frame
        self.next_frame = (self.next_frame + 1) % FRAME_MODULO
        for entry in self.history:
            entry.age = min(entry.age + 1, AGE_LIMIT)
        if self.last_intra_age is not None:
            self.last_intra_age = min(self.last_intra_age + 1, AGE_LIMIT)
        return self.frame_num

    def start_other(self):
        """A JPEG frame or a rejected link frame: only the ages move."""
        return self._start()

    def start_link(self, width, height, rows_per_slice, vertical_range, refresh):
        frame = self._start()
        columns, rows = mb_grid(width, height)
        intra = self.intra_request or self.size != (width, height)
        self.intra_request = False
        self.size = (width, height)
        self.history.insert(0, HistoryEntry(frame, 0, rows, min(rows_per_slice, rows), -(-vertical_range // 16),
                                            intra))
        del self.history[HISTORY_LENGTH:]
        if intra:
            self.last_intra_age = 0
        self.live_valid = [row not in self.pending for row in range(MAP_ROWS)]
        self.pending = set()
        self.lost_header = False

        self.sequence = (self.sequence + 1) % SEQUENCE_MODULO
        self.r_ref = list(self.r_cur)
        first = 0
        if intra or refresh == 0:
            band = range(columns)
            kind = "intra" if intra else "off"
        else:
            if self.band_kind == "band":
                first = self.band_first + self.band_width
                if first >= columns:
                    first = 0
            band = range(first, min(first + refresh, columns))
            kind = "band"
        for column in band:
            self.r_cur[column] = self.sequence
        self.band_kind, self.band_first, self.band_width = kind, first, refresh
        self.current = FrameBand(frame, columns, rows, intra, kind == "band", tuple(band), first, list(self.r_ref),
                                 list(self.r_cur), list(self.live_valid))
        return self.current

    # reports

    def widen(self, rows, entry):
        if rows is None or entry.intra:
            return None
        first, last = rows
        first = max(first - entry.vrange, 0)
        last = min(last + entry.vrange, entry.rows - 1)
        last = min(entry.slice_rows * (last // entry.slice_rows + 1) - 1, entry.rows - 1)
        return first, last

    @staticmethod
    def span_rows(rows):
        return () if rows is None else tuple(range(rows[0], rows[1] + 1))

    def place(self, report, after=None):
        """Apply one report as the block takes it.

        after is, for a report taken while a frame is coded, ("position", m) when it is taken before MB m's
        decision, or ("edge", e) when every MB whose header beat is taken at edge e or later sees it.
        """
        self.counts["LOSS"] += 1
        outcome = self._place(report)
        if outcome.error:
            self.counts["LOSS_ERR"] += 1
        if outcome.intra:
            self.counts["LOSS_INTRA"] += 1
            self.intra_request = True
        if outcome.lost_header:
            self.lost_header = True
        if outcome.clear_map:
            self.live_valid = [False] * MAP_ROWS
        for row in outcome.cleared:
            self.live_valid[row] = False
        self.pending.update(outcome.pending)
        if after is not None and self.current is not None and (outcome.clear_map or outcome.cleared):
            rows = set(range(MAP_ROWS)) if outcome.clear_map else set(outcome.cleared)
            self.current.clears.append((after[0], after[1], rows))
        return outcome

    def _place(self, report):
        if not self.history:
            return ReportOutcome(report, "empty")
        distance = (self.frame_num - report.frame) % FRAME_MODULO
        if distance >= FRAME_MODULO // 2:
            return ReportOutcome(report, "future", error=True)
        named = [index for index, entry in enumerate(self.history) if entry.age < AGE_LIMIT and entry.age == distance]
        if named:
            index = named[0]
            entry = self.history[index]
            if not report.header and report.slice_index * entry.slice_rows >= entry.rows:
                return ReportOutcome(report, "past_frame", index, error=True)
            before_intra = any(self.history[younger].intra for younger in range(index))
            if not report.header:
                if index == 0:
                    first, last = entry.slice_span(report.slice_index)
                    return ReportOutcome(report, "slice", 0, pending=tuple(range(first, last + 1)))
                if before_intra:
                    return ReportOutcome(report, "slice_before_intra", index)
                rows = entry.slice_span(report.slice_index)
                for younger in range(index - 1, 0, -1):
                    rows = self.widen(rows, self.history[younger])
                cleared = self.widen(rows, self.history[0]) if rows is not None else None
                return ReportOutcome(report, "slice", index, cleared=self.span_rows(rows),
                                     pending=self.span_rows(cleared))
            if index == 0:
                return ReportOutcome(report, "header", 0, intra=True, lost_header=True)
            if before_intra:
                return ReportOutcome(report, "header_before_intra", index, lost_header=True)
            return ReportOutcome(report, "header", index, intra=True, clear_map=True, lost_header=True)
        ages = [entry.age for entry in self.history if entry.age < AGE_LIMIT]
        if ages and distance < max(ages):
            return ReportOutcome(report, "not_link", error=True)
        intra_known = self.last_intra_age is not None and self.last_intra_age < AGE_LIMIT
        if intra_known and distance > self.last_intra_age:
            return ReportOutcome(report, "older_before_intra", lost_header=bool(report.header))
        return ReportOutcome(report, "older", intra=True, clear_map=True,
                             lost_header=bool(report.header))


# report port

class ReportPort:
    """Loss reports on the port with exact timing, plus a monitor of every transfer, whoever drives it."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []
        self.task = cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            if dut.loss_valid.value != 1:
                await RisingEdge(dut.loss_valid)
            await RisingEdge(dut.clk)
            if dut.rst_n.value == 1 and dut.loss_valid.value == 1 and dut.loss_ready.value == 1:
                self.transfers.append((cycles_now(), LossReport(value_of(dut.loss_frame), value_of(dut.loss_slice),
                                                                bool(value_of(dut.loss_header)))))

    def drive(self, report):
        self.dut.loss_valid.value = 1
        self.dut.loss_frame.value = report.frame
        self.dut.loss_slice.value = report.slice_index
        self.dut.loss_header.value = int(report.header)

    async def send(self, report, limit=2000):
        """Drive one report from now until it transfers; returns the transfer edge. Call just after an edge."""
        dut = self.dut
        self.drive(report)
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if dut.rst_n.value == 1 and dut.loss_ready.value == 1:
                dut.loss_valid.value = 0
                return cycles_now()
        dut.loss_valid.value = 0
        raise AssertionError(f"loss report {report} not taken within {limit} cycles")

    async def stream(self, reports, limit=2000):
        """Reports back to back, valid never low between them; returns their transfer edges."""
        dut = self.dut
        edges = []
        for report in reports:
            self.drive(report)
            for _ in range(limit):
                await RisingEdge(dut.clk)
                if dut.rst_n.value == 1 and dut.loss_ready.value == 1:
                    edges.append(cycles_now())
                    break
            else:
                dut.loss_valid.value = 0
                raise AssertionError(f"loss report {report} not taken within {limit} cycles")
        dut.loss_valid.value = 0
        return edges

    def idle(self):
        self.dut.loss_valid.value = 0


class HeaderLog:
    """Edge and address of every record header beat accepted at the record input, and the first edge at which
    each start-of-frame header was offered."""

    def __init__(self, dut):
        self.dut = dut
        self.headers = []
        self.sof_offered = []
        self.sof_samples = []
        self.task = cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        at_header = True
        offered = False
        after_sof = False
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                at_header, offered, after_sof = True, False, False
                continue
            if dut.rec_tvalid.value != 1:
                continue
            data = value_of(dut.rec_tdata) or 0
            if at_header and data & 1 and not offered:
                self.sof_offered.append(cycles_now())
                offered = True
            if dut.rec_tready.value != 1:
                continue
            if at_header:
                self.headers.append((cycles_now(), (data >> 16) & 0x3FF, (data >> 32) & 0x3FF, data & 1))
                offered = False
                after_sof = bool(data & 1)
            elif after_sof:
                self.sof_samples.append(cycles_now())
                after_sof = False
            at_header = dut.rec_tlast.value == 1


# the region rule on the decoded stream

def region_failures(band, mbs, header_edges, vrange, label):
    """Every decoded MB of a link frame against the row map, the column rule, the left rule and the vector range.

    band is the FrameBand of the frame, mbs the decoder's MBs in raster order (None where not decoded) and
    header_edges the acceptance edge of each MB's header beat.
    """
    failures = []
    columns, rows = band.columns, band.rows
    left_open = band.left_open()
    for position, mb in enumerate(mbs):
        if mb is None:
            continue
        mb_y, mb_x = divmod(position, columns)
        where = f"{label}: {link.TYPE_NAMES[mb.mb_type]} MB ({mb_x}, {mb_y})"
        if mb.mb_type == MB_INTRA:
            for block, mode in enumerate(mb.modes):
                if not block & 1 and not left_open[mb_x] and mode in (1, 3):
                    failures.append(f"{where} block {block} uses mode {mode} without its left samples")
            continue
        if mb.mb_type not in (MB_SKIP, MB_INTER):
            continue
        if band.intra:
            failures.append(f"{where} in an intra frame")
            continue
        vector = (0, 0) if mb.mb_type == MB_SKIP else tuple(mb.mv)
        invalid = {row for row in range(rows) if not band.start_valid[row]}
        edge = header_edges[position] if position < len(header_edges) else None
        for kind, threshold, cleared in band.clears:
            if (kind == "position" and position >= threshold) or (kind == "edge" and edge is not None and
                                                                  edge >= threshold):
                invalid |= cleared
        read = [mb_y] if mb.mb_type == MB_SKIP else prediction_rows(mb_y, vector[1], rows)
        if invalid & set(read):
            failures.append(f"{where} vector {vector} reads invalid rows {sorted(invalid & set(read))}")
        if band.rules:
            read_columns = [mb_x] if mb.mb_type == MB_SKIP else prediction_columns(mb_x, vector[0], columns)
            dirty = [column for column in read_columns if not no_older(band.r_ref[column], band.r_cur[mb_x])]
            if dirty:
                failures.append(f"{where} vector {vector} reads columns {dirty} whose reference records "
                                f"{[band.r_ref[column] for column in dirty]} are older than its own {band.r_cur[mb_x]}")
        if mb.mb_type == MB_INTER and (abs(vector[0]) > vrange[0] or abs(vector[1]) > vrange[1]):
            failures.append(f"{where} vector {vector} beyond VRANGE {vrange}")
    return failures


def row_readers(result, row, rows):
    """(x, y) of the skip and inter MBs of a model result that read a row."""
    found = []
    for decision in result.decisions:
        if decision.mb_type == MB_SKIP:
            read = [decision.y]
        elif decision.mb_type == MB_INTER:
            read = prediction_rows(decision.y, decision.mv[1], rows)
        else:
            continue
        if row in read:
            found.append((decision.x, decision.y))
    return found


def outcome_differences(mine, model, label):
    """The rules' outcome of a report against the model's LossOutcome."""
    differences = []
    model_cleared = tuple(range(MAP_ROWS)) if model.map_cleared else tuple(model.cleared_rows)
    mine_cleared = tuple(range(MAP_ROWS)) if mine.clear_map else tuple(mine.cleared)
    pairs = [("kind", mine.kind, model.kind), ("cleared rows", mine_cleared, model_cleared),
             ("pending rows", tuple(mine.pending), tuple(model.pending_rows)),
             ("intra request", mine.intra, model.intra_request), ("lost header", mine.lost_header, model.lost_header)]
    for name, ours, theirs in pairs:
        if ours != theirs:
            differences.append(f"{label}: report {mine.report} {name}: rules {ours}, model {theirs}")
    return differences


class RecoveryModel(LinkModel):
    """The link model with reports scheduled at points of the next frame."""

    def __init__(self):
        super().__init__()
        self.schedule = ()

    def encode(self, test, spec, reports=None, **options):
        schedule, self.schedule = list(self.schedule), ()
        return test.encoder.encode_frame(spec.desc(), copy.deepcopy(test.qt), spec.records,
                                         reports=schedule if reports is None else reports, **options)


# base test

class RecoveryTest(LinkTest):
    """Link tests with loss reports, a lossy link to the model's receiver and the recovery checks on every
    link frame."""

    # the header log costs a coroutine step every cycle, so only tests that time reports against records keep one
    log_headers = False

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()
        self.port = ReportPort(self.dut)
        self.header_log = HeaderLog(self.dut) if self.log_headers else None

    def fresh_model(self):
        super().fresh_model()
        self.link_model = RecoveryModel()
        self.rules = RecoveryRules()
        self.receiver = link_receiver.LinkReceiver()
        self.reception = None
        self.region_checked = 0
        self.later_pending = set()
        self.between_events = Counter()

    async def start(self, quality=70, pauses="random", seed=1):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        self.banks = link_banks(quality, quality)
        await self.program_qt(self.banks)
        self.backpressure(pauses, seed=seed)

    # events and status

    async def check_loss(self, label, extra=None):
        """STATUS of the loss unit against the rules, the rules' counts against the model's, then every event and
        counter, with the events of the reports taken between frames."""
        status = await self.status()
        assert not status & STATUS_LOSS_BUSY, f"{label}: STATUS.LOSS_BUSY set with no report outstanding"
        assert bool(status & STATUS_LOST_HDR) == self.rules.lost_header, \
            f"{label}: STATUS.LOST_HDR {int(bool(status & STATUS_LOST_HDR))}, expected {int(self.rules.lost_header)}"
        assert bool(status & regs.STATUS_INTRA_REQ) == self.rules.intra_request, \
            f"{label}: STATUS.INTRA_REQ {int(bool(status & regs.STATUS_INTRA_REQ))}, expected " \
            f"{int(self.rules.intra_request)}"
        model_counts = {name: self.encoder.recovery.counts[name] for name in LOSS_EVENTS}
        rule_counts = {name: self.rules.counts[name] for name in LOSS_EVENTS}
        assert model_counts == rule_counts, f"{label}: report counts of the rules {rule_counts}, model {model_counts}"
        events = Counter(self.between_events)
        events.update(extra or {})
        self.between_events = Counter()
        await self.check_events(extra=dict(events))

    async def wait_loss_idle(self, label, limit=4000):
        start = cycles_now()
        while cycles_now() - start < limit:
            status = await self.status()
            if not status & STATUS_LOSS_BUSY:
                return status
            await ClockCycles(self.dut.clk, 8)
        raise AssertionError(f"{label}: STATUS.LOSS_BUSY still set {limit} cycles after the last report")

    # reports

    async def report_between(self, reports, label):
        """Reports while no frame is open, each taken against the last accepted link frame."""
        outcomes = []
        for report in reports:
            await RisingEdge(self.dut.clk)
            edge = await self.port.send(report)
            outcomes.append(self.take_between(report, label))
            self.logger.info(f"{label}: report {report} taken at cycle {edge} between frames: {outcomes[-1].kind}")
        await self.wait_loss_idle(label)
        return outcomes

    def take_between(self, report, label):
        """One report taken between frames, by the rules and by the model, which must agree."""
        mine = self.rules.place(report)
        model = self.encoder.loss_report(report)
        differences = outcome_differences(mine, model, label)
        assert not differences, "; ".join(differences)
        self.between_events.update(model.events)
        if mine.intra:
            self.intra_pending = True
        self.map_pending.update(mine.pending)
        return mine

    def compare_scheduled(self, result, taken, label):
        """The outcomes of the reports that the model took with a frame against the rules'."""
        model = [outcome for _, outcome in result.loss_outcomes]
        assert len(model) == len(taken), f"{label}: the model took {len(model)} reports, the rules {len(taken)}"
        differences = []
        for mine, theirs in zip(taken, model):
            differences += outcome_differences(mine, theirs, label)
        assert not differences, "; ".join(differences)

    # frames

    def frame_started(self, spec, result, schedule=(), timing=None):
        """The rules at the frame's start and at the points of its scheduled reports; the FrameBand.

        timing maps the index of a scheduled report to ("edge", e) where the bound, not an idle point, says
        which MBs see it.
        """
        timing = timing or {}
        taken = []
        for index, (point, report) in enumerate(schedule):
            if point == "start":
                taken.append(self.rules.place(report))
        if spec.mode != regs.MODE_LINK or result.rejected:
            self.rules.start_other()
            band = None
        else:
            band = self.rules.start_link(spec.width, spec.height, spec.rows_per_slice, spec.vrange[1], spec.refresh)
            assert band.frame == result.frame_num, f"frame numbers differ: rules {band.frame}, model {result.frame_num}"
            assert band.intra == result.intra_frame, \
                f"frame {band.frame}: the rules code an intra frame: {band.intra}, the model {result.intra_frame}"
            assert band.left_open() == list(result.left_open), \
                f"frame {band.frame}: left availability of the rules {band.left_open()}, model {result.left_open}"
        order = sorted((index for index, (point, _) in enumerate(schedule) if point != "start"),
                       key=lambda index: (self.point_rank(schedule[index][0]), index))
        for index in order:
            point, report = schedule[index]
            after = timing.get(index)
            if after is None and isinstance(point, int):
                after = ("position", point)
            elif after is None:
                after = ("position", 0 if point == "verdict" else 1 << 20)
            taken.append(self.rules.place(report, after))
        self.compare_scheduled(result, taken, f"frame {result.frame_num}")
        return band

    @staticmethod
    def point_rank(point):
        return 0 if point == "verdict" else float("inf") if point == "end" else point

    async def recovery_frame(self, spec, label, drops=(), mid=None, exact=True, sent=None):
        """One link frame through the block, the lossy link and the receiver, with every recovery check.

        drops names the packets that the link loses ("header" or slice indices). mid = (position, reports) sends
        reports at an idle point once position MBs are decided: the record input is held, the reports go out once
        the frame store has taken the bursts of those MBs and the pipeline has drained, and the rest of the
        records follow once STATUS.LOSS_BUSY reads 0. sent is the number of records sent before the idle point
        when it differs from position, as for damaged records. With exact clear the packets are checked by their
        invariants and not against the model's bytes.
        """
        await self.program_link(spec)
        await self.check_ref_buf(label)
        first_header = self.headers_taken()
        position, reports = mid if mid is not None else (0, ())
        schedule = [(position, report) for report in reports]
        self.link_model.schedule = schedule
        plan = self.plan_frame(spec, label, None)
        if not exact and not plan.result.rejected:
            for _ in plan.result.packets:
                self.scoreboard.expected.pop()
            plan.deferred = self.scoreboard.defer(len(plan.result.packets), label)
        band = self.frame_started(spec, plan.result, schedule)
        self.logger.info(f"{label}: frame {plan.result.frame_num}, starting at cycle {cycles_now()}")

        if mid is None:
            self.rec.send_beats(records.beat_stream(spec.records))
        else:
            assert position >= 1, f"{label}: an idle point inside a frame follows at least one MB"
            sent = position if sent is None else sent
            self.rec.send_beats(records.beat_stream(spec.records[:sent]))
            await self.rec.idle()
            while len(self.store.bursts) < plan.bursts_before + 2 * sum(plan.result.written[:position]):
                await ClockCycles(self.dut.clk, 10)
            await ClockCycles(self.dut.clk, 200)
            for report in reports:
                await RisingEdge(self.dut.clk)
                edge = await self.port.send(report)
                self.logger.info(f"{label}: report {report} taken at cycle {edge} before MB {position}")
            await self.wait_loss_idle(label)
            self.rec.send_beats(records.beat_stream(spec.records[sent:]))
        await self.finish_link(plan.result, plan.first, label)
        status = await self.status()
        if not exact:
            return await self.close_loose(plan, status, band, first_header, drops, label)
        outcome = await self.close_frame(plan, status)
        if band is not None:
            self.after_frame(spec, plan, band, first_header, drops, label)
        return outcome

    async def close_frame(self, plan, status):
        raised = False
        inside = [outcome.pending_rows for point, outcome in plan.result.loss_outcomes if point not in ("start",)]
        for rows in inside:
            self.later_pending.update(rows)
        if status is not None:
            label = plan.label
            assert not status & STATUS_LOSS_BUSY, f"{label}: STATUS.LOSS_BUSY set after the frame"
            raised = self.encoder.intra_request and not plan.result.rejected
            if raised:
                # a report taken with the frame raised the request for the next one
                assert status & regs.STATUS_INTRA_REQ, f"{label}: STATUS.INTRA_REQ clear after a report raised it"
                status &= ~regs.STATUS_INTRA_REQ
                self.encoder.intra_request = False
        try:
            outcome = await super().close_frame(plan, status)
        finally:
            if raised:
                self.encoder.intra_request = True
        if not plan.result.rejected:
            self.intra_pending = self.encoder.intra_request
        self.map_pending.update(self.later_pending)
        self.later_pending = set()
        # rows lost by write errors and by slices that ended early, which the testbench saw itself
        self.rules.pending.update(self.map_pending)
        return outcome

    async def close_loose(self, plan, status, band, first_header, drops, label):
        """A frame whose decisions depend on when the block took a report: invariants only."""
        spec, result = plan.spec, plan.result
        packets = self.bs.packets[plan.first:plan.first + len(result.packets)]
        seen = [(packet.tuser, packet.data) for packet in packets]
        check_link_packets(seen, result.frame_num, label)
        for tuser, data in seen[1:]:
            assert 8 * len(data) <= spec.budget, f"{label}: slice {(tuser >> 20) & 0x1FF} over budget"
        assert not self.store.pending(), f"{label}: {self.store.pending()} bursts never issued"
        columns, rows = spec.grid()
        stored = self.store.planes(spec.layout, plan.buffer, columns, rows)
        try:
            decoded = self.link_model.decode(seen)
        except link_decoder.LinkError as error:
            raise AssertionError(f"{label}: the model decoder refuses the block's packets: {error}") from error
        difference = first_plane_difference(stored, decoded)
        assert difference is None, f"{label}: frame store against the model decoder: {difference}"
        for item, packet in zip(plan.deferred, packets):
            assert item.packet is packet, f"{label}: a packet was caught out of order"
        self.scoreboard.settle(plan.deferred)
        if status is not None:
            assert not status & STATUS_LOSS_BUSY, f"{label}: STATUS.LOSS_BUSY set after the frame"
        for name in regs.EVENT_NAMES:
            low, high = result.event_range(name)
            self.counts[name][0] += low
            self.counts[name][1] += high
        self.map_start()
        self.check_regions(self.link_model.decoder, result, label)
        self.map_pending.update(self.later_pending)
        self.later_pending = set()
        self.rules.pending.update(self.map_pending)
        self.written = plan.buffer
        self.written_layout = spec.layout
        self.last_size = (spec.width, spec.height)
        self.intra_pending = self.encoder.intra_request
        if band is not None:
            self.after_frame(spec, plan, band, first_header, drops, label)
        return LinkOutcome(result, plan.first, plan.buffer, plan.start, cycles_now())

    def after_frame(self, spec, plan, band, first_header, drops, label):
        """Region rule on the block's own packets as decoded, then the receiver behind the lossy link."""
        decoder = self.link_model.decoder
        assert decoder.header.frame_num == band.frame & 0xFFFF, \
            f"{label}: the decoder holds the header of frame {decoder.header.frame_num}"
        assert list(decoder.header.left_open) == band.left_open(), \
            f"{label}: left map of the block's header {decoder.header.left_open}, rules {band.left_open()}"
        count = len(decoder.mbs)
        headers = [] if self.header_log is None else \
            [edge for edge, *_ in self.header_log.headers[first_header:first_header + count]]
        failures = region_failures(band, decoder.mbs, headers, spec.vrange, label)
        assert not failures, "; ".join(failures[:4]) + (f" and {len(failures) - 4} more" if len(failures) > 4 else "")
        self.region_checked += sum(mb is not None for mb in decoder.mbs)
        packets = [(packet.tuser, packet.data)
                   for packet in self.bs.packets[plan.first:plan.first + len(plan.result.packets)]]
        try:
            self.reception = self.receiver.receive(plan.result.frame_num,
                                                   link_receiver.drop_packets(packets, set(drops)))
        except link_decoder.LinkError as error:
            raise AssertionError(f"{label}: the receiver refuses what the link delivered: {error}") from error

    def headers_taken(self):
        return 0 if self.header_log is None else len(self.header_log.headers)

    def receiver_difference(self, spec):
        """Where the receiver differs from the encoder's reconstruction in the frame store, or None."""
        columns, rows = spec.grid()
        stored = self.store.planes(self.written_layout, self.written, columns, rows)
        seen = self.reception.reconstruction
        if seen is None:
            return "the receiver holds no picture"
        return first_plane_difference(seen, stored)

    async def jpeg_between(self, label, adapt=0):
        """A JPEG frame between link frames: the history ages and nothing else in the rules changes."""
        spec = FrameSpec(32, 16, 1, rows_per_slice=1, adapt=adapt, content="random", rng=self.np_rng,
                         qtables=self.banks[0])
        result, _ = await self.run_frame(spec, label=label)
        self.rules.start_other()
        return result


class SceneTest(RecoveryTest):
    """A moving scene of one size, frames built from the reference that the block wrote."""

    def scene_at(self, width, height, pan=(2, 1), fresh=1, roles=None, **fields):
        extra = {} if roles is None else {"roles": roles}
        self.scene = LinkScene(width, height, self.np_rng, pan=pan, fresh=fresh, **extra)
        self.layout = layout_for(*mb_grid(width, height), self.rng)
        self.fields = dict(fields)
        self.number = 0

    def next_spec(self, **fields):
        merged = dict(self.fields)
        merged.update(fields)
        spec = LinkSpec(self.scene.width, self.scene.height, self.scene.frame(self.number), layout=self.layout,
                        **merged)
        self.number += 1
        self.build_records(spec)
        return spec

    def vector_spec(self, vector_of):
        """A frame of one-row slices moved from the written reference by vector_of(x, y)."""
        columns, rows = mb_grid(self.width, self.height)
        reference = self.reference_for(LinkSpec(self.width, self.height, None))
        vectors = {(x, y): vector_of(x, y) for y in range(rows) for x in range(columns)}
        planes = moved_source(reference, vectors, self.np_rng, noise=1)
        spec = LinkSpec(self.width, self.height, planes, layout=self.layout, rows_per_slice=1, vrange=(16, 16),
                        lambda_=64, vectors=vectors)
        self.build_records(spec)
        return spec

    async def frame(self, label, drops=(), mid=None, exact=True, extra=None, **fields):
        spec = self.next_spec(**fields)
        outcome = await self.recovery_frame(spec, label, drops=drops, mid=mid, exact=exact)
        await self.check_loss(label, extra)
        return spec, outcome

    def must_match(self, spec, label):
        difference = self.receiver_difference(spec)
        assert difference is None, f"{label}: the receiver differs from the encoder's reconstruction: {difference}"

    def must_differ(self, spec, label):
        assert self.receiver_difference(spec) is not None, \
            f"{label}: the receiver matches although a packet was lost, so the test shows nothing"
