"""Recovery of the link mode: frame history, loss reports, widening, refresh band and the lost-header rule.

Follows the specification, section "Link mode", subsection "Recovery", and
the interface manual, section "Loss reports". The encoder (encoder.Encoder)
owns one Recovery and applies the outcome of each report to its live map,
pending rows and intra request; link.encode_frame applies reports at exact
points of a frame (see ReportSchedule).
"""

from collections import Counter
from dataclasses import dataclass, field

FRAME_MODULUS = 1 << 16
AGE_MAX = 1 << 15
HISTORY_LENGTH = 5
SEQ_MODULUS = 1 << 10
SEQ_HALF = 1 << 9
MAX_COLUMNS = 256

# points of a frame at which a scheduled report is taken
BEFORE_START = "start"
AFTER_VERDICT = "verdict"
FRAME_END = "end"

LOSS_EVENTS = ("LOSS", "LOSS_ERR", "LOSS_INTRA")


@dataclass(frozen=True)
class LossReport:
    """One transfer on the loss-report port: frame number, slice index and header flag."""

    frame: int
    slice_index: int = 0
    header: bool = False


@dataclass
class HistoryEntry:
    """One accepted link frame of the history; entry 0 is the current frame."""

    frame_num: int
    age: int
    rows: int
    slice_rows: int
    vrows: int
    intra: bool

    @property
    def too_old(self):
        return self.age >= AGE_MAX

    def slice_span(self, slice_index):
        """(first, last) MB rows of a slice, or None for a slice past the frame."""
        first = slice_index * self.slice_rows
        if first >= self.rows:
            return None
        return first, min(first + self.slice_rows - 1, self.rows - 1)


@dataclass
class LossOutcome:
    """What one report did.

    kind names the row of the placement tables that decided it: "empty"
    (history empty), "future" (a frame not yet started), "past_frame" (a
    slice past its frame), "not_link" (a JPEG or rejected frame), "slice",
    "slice_before_intra", "header", "header_before_intra", "older" (older
    than the history) and "older_before_intra". entry is the matching
    history entry k. widened lists the rows after each step of the widening,
    from the slice rows of entry k down to entry 0. cleared holds the rows A
    cleared in the live map and pending the rows ORed into the pending rows,
    each as (first, last) or None. map_cleared is set when the whole live
    map was cleared. events counts LOSS, LOSS_ERR and LOSS_INTRA.
    """

    report: LossReport
    kind: str
    distance: int | None = None
    entry: int | None = None
    widened: list = field(default_factory=list)
    cleared: tuple | None = None
    pending: tuple | None = None
    map_cleared: bool = False
    intra_request: bool = False
    lost_header: bool = False
    events: Counter = field(default_factory=Counter)

    @property
    def cleared_rows(self):
        return range(self.cleared[0], self.cleared[1] + 1) if self.cleared else range(0)

    @property
    def pending_rows(self):
        return range(self.pending[0], self.pending[1] + 1) if self.pending else range(0)


def widen_step(span, entry):
    """The rows [a, b] widened through one history entry, or None after an intra frame."""
    if span is None or entry.intra:
        return None
    a, b = span
    v, rows, slice_rows = entry.vrows, entry.rows, entry.slice_rows
    low = max(a - v, 0)
    high = min(b + v, rows - 1)
    return low, min(slice_rows * (high // slice_rows + 1) - 1, rows - 1)


def no_older(a, b):
    """Refresh record a is no older than record b (wrap-safe over 2^10)."""
    return (a - b) % SEQ_MODULUS < SEQ_HALF


@dataclass
class Band:
    """The refresh band of one accepted link frame.

    first is p, width W, band whether the frame had a band of W > 0 columns
    (neither intra nor W = 0), rules whether the column and left rules apply,
    seq the frame's sequence number and columns its MB columns.
    """

    seq: int
    first: int
    width: int
    band: bool
    rules: bool
    columns: int

    @property
    def refresh_pos(self):
        """REFRESH_POS: FIRST in bits 7:0, BAND in bit 8."""
        return (self.first & 0xFF) | (int(self.band) << 8)

    def columns_refreshed(self):
        if not self.band:
            return range(self.columns)
        return range(self.first, min(self.first + self.width, self.columns))


class Recovery:
    """History, last intra frame, lost-header rule and refresh records of the block."""

    def __init__(self):
        self.history = []
        self.last_intra_age = None
        self.lost_header = False
        self.seq = 0
        self.ref_records = [0] * MAX_COLUMNS
        self.cur_records = [0] * MAX_COLUMNS
        self.band = None
        self.counts = Counter()

    # frame starts and verdicts

    def frame_start(self, count=1):
        """Every frame start of either mode ages each entry and the last intra frame, saturating at 2^15."""
        for entry in self.history:
            entry.age = min(entry.age + count, AGE_MAX)
        if self.last_intra_age is not None:
            self.last_intra_age = min(self.last_intra_age + count, AGE_MAX)

    def accept(self, frame_num, rows, columns, slice_rows, vrange_vertical, intra, width):
        """The verdict of an accepted link frame: history entry 0, sequence number, records and band."""
        entry = HistoryEntry(frame_num, 0, rows, min(slice_rows, rows), -(-vrange_vertical // 16), intra)
        self.history = [entry] + self.history[:HISTORY_LENGTH - 1]
        if intra:
            self.last_intra_age = 0

        previous = self.band
        first = 0
        if previous is not None and previous.band:
            first = previous.first + previous.width
            if first >= columns:
                first = 0
        self.seq = (self.seq + 1) % SEQ_MODULUS
        band = Band(self.seq, first, width, width > 0 and not intra, width > 0, columns)
        self.ref_records = list(self.cur_records)
        if band.band:
            for column in band.columns_refreshed():
                self.cur_records[column] = self.seq
        else:
            self.cur_records = [self.seq] * MAX_COLUMNS
        self.band = band
        return band

    # refresh rules of the frame being coded

    def column_allowed(self, mb_x, mv_x, columns):
        """Column rule of a skip (mv_x = 0) or inter candidate of the MB in column mb_x."""
        if self.band is None or not self.band.rules:
            return True
        last = 16 * columns - 1
        first_column = min(max(16 * mb_x + mv_x, 0), last) // 16
        last_column = min(max(16 * mb_x + 15 + mv_x, 0), last) // 16
        own = self.cur_records[mb_x]
        return all(no_older(self.ref_records[column], own) for column in range(first_column, last_column + 1))

    def left_open(self, mb_x):
        """The left rule: the samples in the MB to the left of column mb_x may be used."""
        if mb_x == 0:
            return False
        if self.band is None or not self.band.rules:
            return True
        return no_older(self.cur_records[mb_x - 1], self.cur_records[mb_x])

    def left_open_columns(self, columns):
        return [self.left_open(mb_x) for mb_x in range(columns)]

    # reports

    def place(self, report, frame_num):
        """Place and widen a report against the history; frame_num is FRAME_NUM, the frame started last.

        Returns a LossOutcome; the caller applies it to the live map, the
        pending rows and the intra request, and this object takes the
        lost-header rule and the event counts.
        """
        outcome = LossOutcome(report, "empty")
        outcome.events["LOSS"] += 1
        if self.history:
            self.decide(outcome, report, frame_num)
        if outcome.lost_header:
            self.lost_header = True
        if outcome.intra_request:
            outcome.events["LOSS_INTRA"] += 1
        self.counts.update(outcome.events)
        return outcome

    def decide(self, outcome, report, frame_num):
        distance = (frame_num - report.frame) % FRAME_MODULUS
        outcome.distance = distance
        live = [entry for entry in self.history if not entry.too_old]
        intra_age = self.last_intra_age if self.last_intra_age is not None and self.last_intra_age < AGE_MAX else None

        if distance >= AGE_MAX:
            outcome.kind = "future"
            outcome.events["LOSS_ERR"] += 1
            return
        match = next((index for index, entry in enumerate(live) if entry.age == distance), None)
        if match is not None:
            entry = live[match]
            if not report.header and entry.slice_span(report.slice_index) is None:
                outcome.kind = "past_frame"
                outcome.events["LOSS_ERR"] += 1
                return
            outcome.entry = match
            self.on_frame(outcome, report, match)
            return
        if live and distance < live[-1].age:
            outcome.kind = "not_link"
            outcome.events["LOSS_ERR"] += 1
            return
        if intra_age is not None and distance > intra_age:
            outcome.kind = "older_before_intra"
            outcome.lost_header = report.header
            return
        outcome.kind = "older"
        outcome.intra_request = True
        outcome.map_cleared = True
        outcome.lost_header = report.header

    def on_frame(self, outcome, report, k):
        before_intra = any(entry.intra for entry in self.history[:k])
        if report.header:
            outcome.lost_header = True
            if k >= 1 and before_intra:
                outcome.kind = "header_before_intra"
                return
            outcome.kind = "header"
            outcome.intra_request = True
            outcome.map_cleared = k >= 1
            return
        span = self.history[k].slice_span(report.slice_index)
        if k == 0:
            outcome.kind = "slice"
            outcome.widened = [span]
            outcome.pending = span
            return
        if before_intra:
            outcome.kind = "slice_before_intra"
            return
        outcome.kind = "slice"
        outcome.widened = [span]
        for g in range(k - 1, -1, -1):
            span = widen_step(span, self.history[g])
            outcome.widened.append(span)
            if span is None:
                break
        outcome.widened += [None] * (k + 1 - len(outcome.widened))
        # widened[i] is the span after widening through entry k - i
        outcome.cleared = outcome.widened[k - 1]
        outcome.pending = outcome.widened[k]


class ReportSchedule:
    """Reports to apply at exact points of one frame, for Encoder.encode_frame(reports=...).

    Each item is (point, report), with report a LossReport or a tuple
    (frame, slice index, header flag). The point is one of

    * "start": taken before the frame's verdict, against the history from
      before the frame (a report completing before the cycle in which the
      frame-start condition is met, whose widening the frame start waits for);
    * "verdict": taken after the verdict, before MB 0 is decided, against the
      frame as entry 0 when it is an accepted link frame and against the
      history from before otherwise (a report completing in the frame-start
      cycle or before the verdict);
    * an integer m: taken between two MB decisions, after MB m - 1 and before
      MB m (raster position) is decided, so MB m's region check and, when MB
      m is the first of its slice, the slice's table set see it; m = 0 is
      the same as "verdict", and m at or past the frame's MB count is the
      same as "end";
    * "end": after the frame's last MB decision, the same as calling
      Encoder.loss_report between this frame and the next.

    Reports at one point are taken in the order given. In a JPEG or rejected
    frame every point after "start" is the same as "verdict". A schedule is
    used up by the frame that takes it; encode_frame makes a new one from a
    list on every call, so a list can be given to a copy of the encoder too.
    """

    def __init__(self, items=()):
        self.items = []
        for order, (point, report) in enumerate(items):
            if not isinstance(report, LossReport):
                report = LossReport(*report)
            self.items.append((self.rank(point), order, point, report))
        self.items.sort(key=lambda item: (item[0], item[1]))
        self.outcomes = []

    @staticmethod
    def rank(point):
        if point == BEFORE_START:
            return -2
        if point == AFTER_VERDICT:
            return 0
        if point == FRAME_END:
            return float("inf")
        if isinstance(point, int) and point >= 0:
            return point
        raise ValueError(f"report point {point!r}: 'start', 'verdict', 'end' or an MB position")

    def take(self, state, upto):
        """Apply every report whose point is at or before upto (-2 start, m before MB m, inf end)."""
        while self.items and self.items[0][0] <= upto:
            _, _, point, report = self.items.pop(0)
            self.outcomes.append((point, state.loss_report(report)))

    def events(self):
        counts = Counter()
        for _, outcome in self.outcomes:
            counts.update(outcome.events)
        return counts


def reports_for_drops(drops):
    """The reports a receiver sends for lost packets, in the order it finds the losses.

    drops holds (frame number, slice index) for a lost slice packet and
    (frame number, "header") for a lost frame-header packet. A lost header
    gives one header report, whose slice index is 0; every slice of that
    frame counts as lost at the receiver without a report of its own.
    """
    reports = []
    for frame, what in drops:
        if what == "header":
            reports.append(LossReport(frame & 0xFFFF, 0, True))
        else:
            reports.append(LossReport(frame & 0xFFFF, int(what), False))
    return reports
