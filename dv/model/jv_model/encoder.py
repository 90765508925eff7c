"""Transaction-level model of jv_venc.

Follows the specification sections "Frames and slices", "Symbols", "Huffman
tables", "Rate guard" and "Errors", and the interface manual sections
"Bitstream packets" and "Registers". Link frames are coded by the link
module with the same cross-frame state.
"""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from . import dct, huffman, records
from .recovery import LossReport, Recovery, ReportSchedule
from .regs import (EVENT_NAMES, MODE_JPEG, MODE_LINK, STATUS_CUR_SET_LSB, STATUS_INIT_DONE, STATUS_INTRA_REQ,
                   STATUS_LOST_HDR, STATUS_REF_BUF, STATUS_SET_PENDING)

MAX_WIDTH = 4096
MAX_HEIGHT = 2176
ROW_END_RESERVE = 31
FRAME_NUM_MASK = 0xFFFF
# the first frame after reset is numbered 0
FIRST_FRAME_NUMBER = 0
REF_MAP_ROWS = 136

PKT_JPEG_HEADER = 0
PKT_JPEG_SLICE = 1

MCU_CODED = "coded"
MCU_FALLBACK = "fallback"
MCU_FILL = "fill"

RECORD_EVENTS = ("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC")

SOF0_SAMPLING = {
    records.CHROMA_GRAY: (0x11,),
    records.CHROMA_420: (0x22, 0x11, 0x11),
    records.CHROMA_422: (0x21, 0x11, 0x11),
    records.CHROMA_444: (0x11, 0x11, 0x11),
}


def tuser(kind, frame_num, slice_index):
    return (kind & 0xF) | ((frame_num & FRAME_NUM_MASK) << 4) | ((slice_index & 0x1FF) << 20)


def allowance(bits):
    """Counted bits plus one stuffed byte for every byte they can complete."""
    return bits + 8 * ((bits + 7) // 8)


def extra_bits(value):
    """(category, extra bits) of a DC difference or AC coefficient."""
    category = abs(int(value)).bit_length()
    extra = value if value >= 0 else value + (1 << category) - 1
    return category, int(extra)


@dataclass
class FrameDesc:
    """The shadowed descriptor fields that JPEG mode uses."""

    mode: int
    chroma: int
    adapt: bool
    qbank: int
    width: int
    height: int
    rows_per_slice: int
    budget: int

    @classmethod
    def from_dict(cls, desc):
        return cls(
            mode=int(desc["mode"]),
            chroma=records.chroma_code(desc["chroma"]),
            adapt=bool(desc["adapt"]),
            qbank=int(desc["qbank"]),
            width=int(desc["width"]),
            height=int(desc["height"]),
            rows_per_slice=int(desc["rows_per_slice"]),
            budget=int(desc["budget"]),
        )


@dataclass
class Symbol:
    table: int
    value: int
    extra: int = 0
    extra_len: int = 0


@dataclass
class Job:
    """One MCU position as jv_mbuf issues it; blocks is None for a fill job."""

    position: int
    blocks: list | None


@dataclass
class IntakeRecord:
    """What the intake did with one record: its events and the jobs issued up to it."""

    events: Counter
    jobs_after: int


@dataclass
class FrameResult:
    """Everything one frame produces.

    packets are (TUSER, bytes) in output order, the header first. events
    counts each EVENT bit's occurrences. In an aborted frame some counts
    depend on how far the intake and jv_md had run when the parity error
    came, so event_ranges gives (low, high) for those and events holds the
    case of an abort seen at once. slice_bits lists SLICE_BITS of every
    slice that jv_md finished; in an aborted frame only the slices before
    the failing one are listed, because whether jv_md finished that one is a
    matter of timing.

    mcu_kinds and mcu_bits (counted bits e) cover every MCU position that
    went through the guard, including the one whose symbol failed parity.
    quantized lists, for every MCU packed whole, its blocks in coding order
    as 64 coefficients in natural order, as a decoder reconstructs them: a
    fallback keeps only the DC and a fill repeats the predicted DC.
    coefficients() arranges them like decoder.decode_coefficients.

    A link frame (mode 1) also holds reconstruction, its planes of
    whole MBs, decisions, one link.MbDecision per MB, the table-set
    identifier, whether its header carried code lengths, whether it was
    coded as an intra frame and the reference buffer it wrote. Its
    mcu_kinds name the MB types and mcu_bits hold each MB's b. slices holds
    what became of each slice (link.SliceOutcome), written whether each MB
    went to the reference buffer, marked_rows the rows that the frame's own
    slices marked pending invalid, and ref_valid the reference map that the
    frame was decided against.

    Recovery adds loss_outcomes, (point, recovery.LossOutcome) of every
    report taken with the frame, band (recovery.Band) of an accepted link
    frame, left_open, per MB column whether the left rule lets intra MBs use
    the samples of the MB to the left (the left map of its header), and
    lost_header_in, whether the lost-header rule was in force at the
    verdict.
    """

    frame_num: int
    rejected: bool = False
    packets: list = field(default_factory=list)
    events: dict = field(default_factory=lambda: {name: 0 for name in EVENT_NAMES})
    event_ranges: dict = field(default_factory=dict)
    slice_bits: list = field(default_factory=list)
    fb_bound: int = 0
    fb_current: int = 0
    fb_default: int = 0
    fallback_mcus: list = field(default_factory=list)
    mcu_kinds: list = field(default_factory=list)
    mcu_bits: list = field(default_factory=list)
    quantized: list = field(default_factory=list)
    table_set: huffman.TableSet | None = None
    qtables: tuple = ()
    columns: int = 0
    rows: int = 0
    chroma: int = 0
    aborted: bool = False
    abort_position: int | None = None
    built_set: huffman.TableSet | None = None
    mode: int = MODE_JPEG
    reconstruction: dict | None = None
    decisions: list = field(default_factory=list)
    set_id: int = 0
    lengths_carried: bool = False
    intra_frame: bool = False
    ref_buf: int | None = None
    slices: list = field(default_factory=list)
    written: list = field(default_factory=list)
    marked_rows: list = field(default_factory=list)
    ref_valid: list = field(default_factory=list)
    loss_outcomes: list = field(default_factory=list)
    band: object = None
    left_open: list = field(default_factory=list)
    lost_header_in: bool = False

    @property
    def link_packets(self):
        """The packets as bytes, the header first."""
        return [data for _, data in self.packets]

    @property
    def jpeg(self):
        """The concatenated packets, a complete JPEG file unless the frame was rejected."""
        return b"".join(data for _, data in self.packets)

    def coefficients(self):
        """Coded coefficients {component: array[blocks_y][blocks_x][64]} as a decoder returns them."""
        if self.rejected or self.aborted:
            raise ValueError("a rejected or aborted frame has no complete set of coefficients")
        if self.mode != MODE_JPEG:
            raise ValueError("a link frame has no JPEG coefficients")
        mcu_w, mcu_h, _, _ = records.mcu_geometry(self.chroma)
        layout = records.block_layout(self.chroma)
        shapes = {"Y": (self.rows * mcu_h // 8, self.columns * mcu_w // 8)}
        if self.chroma != records.CHROMA_GRAY:
            shapes["Cb"] = shapes["Cr"] = (self.rows, self.columns)
        planes = {name: np.zeros(shape + (64,), dtype=np.int64) for name, shape in shapes.items()}
        for position, blocks in enumerate(self.quantized):
            mcu_y, mcu_x = divmod(position, self.columns)
            for (plane, top, left), block in zip(layout, blocks):
                scale_y = mcu_h // 8 if plane == "Y" else 1
                scale_x = mcu_w // 8 if plane == "Y" else 1
                planes[plane][mcu_y * scale_y + top // 8, mcu_x * scale_x + left // 8] = block
        return planes

    def event_range(self, name):
        return self.event_ranges.get(name, (self.events[name], self.events[name]))


class Packer:
    """Bit packer of one packet with 0xFF stuffing and the rate guard's data count D."""

    def __init__(self):
        self.data = bytearray()
        self.accumulator = 0
        self.filled = 0
        self.data_bits = 0

    def put(self, value, length, counted=True):
        """Append bits, most significant first; counted bits and their stuffing enter D."""
        self.accumulator = (self.accumulator << length) | (value & ((1 << length) - 1))
        self.filled += length
        while self.filled >= 8:
            self.filled -= 8
            byte = (self.accumulator >> self.filled) & 0xFF
            self.data.append(byte)
            if byte == 0xFF:
                self.data.append(0x00)
                if counted:
                    self.data_bits += 8
        self.accumulator &= (1 << self.filled) - 1
        if counted:
            self.data_bits += length

    def pad(self):
        if self.filled:
            self.put((1 << (8 - self.filled)) - 1, 8 - self.filled, counted=False)

    def marker(self, code):
        if self.filled:
            raise AssertionError("marker written inside a byte")
        self.data += bytes((0xFF, code))


def segment(code, body):
    return bytes((0xFF, code)) + (len(body) + 2).to_bytes(2, "big") + bytes(body)


def frame_header(desc, qtables, table_set, columns):
    """The frame-header packet: SOI, DQT, DHT, SOF0, DRI, SOS."""
    gray = desc.chroma == records.CHROMA_GRAY
    components = 1 if gray else 3

    dqt = bytearray()
    for table_id in range(1 if gray else 2):
        dqt.append(table_id)
        dqt += bytes(qtables[table_id][k] for k in dct.ZIGZAG)

    dht = bytearray()
    classes = [(0x00, huffman.TABLE_DC_LUMA), (0x10, huffman.TABLE_AC_LUMA)]
    if not gray:
        classes += [(0x01, huffman.TABLE_DC_CHROMA), (0x11, huffman.TABLE_AC_CHROMA)]
    for class_id, table_id in classes:
        dht.append(class_id)
        dht += table_set[table_id].dht_bytes()

    sof = bytearray((8,))
    sof += desc.height.to_bytes(2, "big") + desc.width.to_bytes(2, "big")
    sof.append(components)
    for index, sampling in enumerate(SOF0_SAMPLING[desc.chroma]):
        sof += bytes((index + 1, sampling, 0 if index == 0 else 1))

    sos = bytearray((components,))
    for index in range(components):
        sos += bytes((index + 1, 0x00 if index == 0 else 0x11))
    sos += bytes((0x00, 0x3F, 0x00))

    dri = bytes((0xFF, 0xDD, 0x00, 0x04)) + columns.to_bytes(2, "big")
    return (
        bytes((0xFF, 0xD8))
        + segment(0xDB, dqt)
        + segment(0xC4, dht)
        + segment(0xC0, sof)
        + dri
        + segment(0xDA, sos)
    )


def block_symbols(quantized, predictor, dc_table, ac_table, with_ac):
    """Symbols of one block, quantized in natural order; AC left out for a fallback."""
    scan = quantized[list(dct.ZIGZAG)]
    category, extra = extra_bits(int(scan[0]) - predictor)
    symbols = [Symbol(dc_table, category, extra, category)]
    if not with_ac:
        symbols.append(Symbol(ac_table, huffman.EOB))
        return symbols
    previous = 0
    for index in np.flatnonzero(scan[1:]) + 1:
        run = int(index) - previous - 1
        while run > 15:
            symbols.append(Symbol(ac_table, huffman.ZRL))
            run -= 16
        size, extra = extra_bits(int(scan[index]))
        symbols.append(Symbol(ac_table, (run << 4) | size, extra, size))
        previous = int(index)
    if previous != 63:
        symbols.append(Symbol(ac_table, huffman.EOB))
    return symbols


TABLES_OF = {
    False: (huffman.TABLE_DC_LUMA, huffman.TABLE_AC_LUMA),
    True: (huffman.TABLE_DC_CHROMA, huffman.TABLE_AC_CHROMA),
}


def mcu_symbols(quantized, components, predictors, kind):
    """Symbols of every block of an MCU and the predictors after it."""
    symbols = []
    after = dict(predictors)
    for index, component in enumerate(components):
        dc_table, ac_table = TABLES_OF[component != "Y"]
        if kind == MCU_FILL:
            symbols.append(Symbol(dc_table, 0))
            symbols.append(Symbol(ac_table, huffman.EOB))
            continue
        block = quantized[index]
        symbols += block_symbols(block, after[component], dc_table, ac_table, kind == MCU_CODED)
        after[component] = int(block[0])
    return symbols, after


def symbol_bits(symbols, table_set):
    total = 0
    for symbol in symbols:
        length = table_set[symbol.table].length.get(symbol.value, 0)
        if length == 0:
            raise AssertionError(f"symbol {symbol.value:#x} has no code in table {symbol.table}")
        total += length + symbol.extra_len
    return total


class Encoder:
    """Cross-frame state of the block and the coding of one frame at a time."""

    def __init__(self):
        self.next_frame_num = FIRST_FRAME_NUMBER
        self.current = huffman.DEFAULT_SET
        self.pending = None
        self.parity_pending = False
        self.last_built_half = 1
        self.counting = False
        self.histogram = self.empty_histogram()
        self.set_id = 0
        self.last_set_id = 0
        self.link_header_carried = False
        self.intra_request = True
        self.link_size = None
        self.ref_buf = 0
        self.ref_written = False
        self.reference = None
        # link reference map: every row invalid after reset, nothing pending
        self.ref_valid = [False] * REF_MAP_ROWS
        self.pending_rows = set()
        self.recovery = Recovery()
        self.started = False

    @staticmethod
    def empty_histogram():
        return [Counter() for _ in range(huffman.NUM_TABLES)]

    @property
    def cur_set(self):
        """STATUS.CUR_SET: 0 default, 1 half 0, 2 half 1."""
        return {"default": 0, "half0": 1, "half1": 2}[self.current.name]

    @property
    def set_pending(self):
        return self.pending is not None

    @property
    def intra_req(self):
        """STATUS.INTRA_REQ; a size change forces an intra frame without showing here."""
        return self.intra_request

    def status(self):
        """STATUS as read between frames, FRAME_OPEN and BUILD_BUSY low.

        LOST_HDR follows the lost-header rule. The model takes each report at
        once, so LOSS_BUSY reads 0 here, as it does once the report queue has
        drained and the last widening has ended.
        """
        value = STATUS_INIT_DONE | (self.cur_set << STATUS_CUR_SET_LSB)
        if self.set_pending:
            value |= STATUS_SET_PENDING
        if self.ref_buf:
            value |= STATUS_REF_BUF
        if self.intra_request:
            value |= STATUS_INTRA_REQ
        if self.recovery.lost_header:
            value |= STATUS_LOST_HDR
        return value

    @property
    def refresh_pos(self):
        """REFRESH_POS of the last accepted link frame, 0 before the first."""
        band = self.recovery.band
        return band.refresh_pos if band is not None else 0

    @property
    def frame_num(self):
        """FRAME_NUM, the number of the frame started last (0 after reset)."""
        return (self.next_frame_num - 1) & FRAME_NUM_MASK if self.started else FIRST_FRAME_NUMBER

    # loss reports

    def loss_report(self, frame, slice_index=0, header=False):
        """Take one loss report now and apply its outcome (recovery.LossOutcome, which it returns).

        Called between frames this is a report taken with the previous frame
        as the current one: before the next frame's verdict, so against the
        history from before that frame. The live map (ref_valid) loses the
        rows A, or every row, the pending rows take the rows B, and the intra
        request and the lost-header rule are raised as the outcome says.
        frame may be a recovery.LossReport, which then stands for all three
        arguments. Reports at points inside a frame are given to
        encode_frame(reports=...).
        """
        if isinstance(frame, LossReport):
            report = frame
        else:
            report = LossReport(frame & FRAME_NUM_MASK, slice_index, bool(header))
        outcome = self.recovery.place(report, self.frame_num)
        if outcome.map_cleared:
            self.ref_valid[:] = [False] * len(self.ref_valid)
        for row in outcome.cleared_rows:
            self.ref_valid[row] = False
        self.pending_rows.update(outcome.pending_rows)
        if outcome.intra_request:
            self.intra_request = True
        return outcome

    def advance_frames(self, count):
        """Frame starts of count JPEG frames with ADAPT clear, without coding them.

        FRAME_NUM and the ages of the history move as they would; nothing else
        of the state changes, so a test reaches a frame-number wrap or an age
        of 2^15 without coding that many frames.
        """
        if count <= 0:
            return
        self.next_frame_num = (self.next_frame_num + count) & FRAME_NUM_MASK
        self.started = True
        self.recovery.frame_start(count)

    def reset(self):
        self.__init__()

    def discard_leading(self, record_list):
        """Records ahead of the first start-of-frame record after reset: each is discarded as EXTRA_REC."""
        parsed = records.parse_stream(records.beat_stream(record_list))
        events = {name: 0 for name in EVENT_NAMES}
        events["EXTRA_REC"] = len(parsed)
        return events

    # frame start

    def start_frame(self):
        frame_num = self.next_frame_num
        self.next_frame_num = (self.next_frame_num + 1) & FRAME_NUM_MASK
        self.started = True
        self.recovery.frame_start()
        return frame_num

    def select_set(self, desc):
        before = self.current
        if self.parity_pending:
            self.current = huffman.DEFAULT_SET
            self.set_id = 0
            self.pending = None
            self.parity_pending = False
        elif desc.adapt and self.pending is not None:
            self.current = self.pending
            self.pending = None
            self.last_set_id = self.last_set_id % 255 + 1
            self.set_id = self.last_set_id
        if self.current is not before:
            self.link_header_carried = False

    def check_frame(self, desc, result):
        """Rejection reasons of the specification, section "Frames and slices"."""
        blocks = records.block_is_chroma(desc.chroma)
        result.fb_current = huffman.fallback_bound(self.current, blocks)
        result.fb_default = huffman.fallback_bound(huffman.DEFAULT_SET, blocks)
        result.fb_bound = max(result.fb_current, result.fb_default)
        if not (1 <= desc.width <= MAX_WIDTH and 1 <= desc.height <= MAX_HEIGHT):
            return "size"
        if desc.rows_per_slice == 0:
            return "slice rows"
        columns, rows = records.mcu_grid(desc.width, desc.height, desc.chroma)
        rows_max = min(desc.rows_per_slice, rows)
        mcus_max = rows_max * columns
        if desc.budget < ROW_END_RESERVE * rows_max + mcus_max * result.fb_bound:
            return "budget"
        return None

    # record intake

    def intake(self, parsed_records, columns, rows, chroma, beats_expected=None, unpack=None):
        """Jobs for every MCU position in raster order, and what happened to each record."""
        total = columns * rows
        if beats_expected is None:
            beats_expected = 1 + records.mcu_geometry(chroma)[3]
        if unpack is None:
            def unpack(beats):
                return records.beats_to_blocks(beats[1:], chroma)
        jobs = []
        log = []
        for record in parsed_records:
            events = Counter()
            position = len(jobs)
            address = record.mcu_y * columns + record.mcu_x
            inside = record.mcu_x < columns and record.mcu_y < rows
            if position == total:
                events["EXTRA_REC"] += 1
            elif not inside or address < position:
                events["ORDER"] += 1
            else:
                if address > position:
                    events["ORDER"] += 1
                    jobs.extend(Job(skipped, None) for skipped in range(position, address))
                if len(record.beats) < beats_expected:
                    events["SHORT_REC"] += 1
                    jobs.append(Job(address, None))
                elif len(record.beats) > beats_expected:
                    events["LONG_REC"] += 1
                    jobs.append(Job(address, None))
                else:
                    jobs.append(Job(address, unpack(record.beats)))
            log.append(IntakeRecord(events, len(jobs)))
        records_end = len(jobs)
        cut_short = records_end < total
        if cut_short:
            jobs.extend(Job(remaining, None) for remaining in range(records_end, total))
        return jobs, log, cut_short, records_end

    # coding

    def encode_frame(self, desc, qt_banks, record_list, parity_fail=None, reports=(), **link_options):
        """Code one frame from its records, up to but not including the next start-of-frame record.

        parity_fail=(table, symbol) makes the first look-up of that entry in the
        frame fail its parity check. A descriptor with mode 1 is a link frame,
        coded by link.encode_frame, which also takes link_options. reports
        lists loss reports as (point, report) taken at exact points of the
        frame, as recovery.ReportSchedule describes; their outcomes are in the
        result's loss_outcomes and their events in its events.
        """
        schedule = reports if isinstance(reports, ReportSchedule) else ReportSchedule(reports)
        if int(desc["mode"]) == MODE_LINK:
            from . import link
            return link.encode_frame(self, desc, qt_banks, record_list, parity_fail, reports=schedule,
                                     **link_options)
        if link_options:
            raise ValueError(f"options {sorted(link_options)} apply to link frames only")
        result = self.encode_jpeg(desc, qt_banks, record_list, parity_fail, schedule)
        schedule.take(self, float("inf"))
        result.loss_outcomes = list(schedule.outcomes)
        for name, count in schedule.events().items():
            result.events[name] += count
        return result

    def encode_jpeg(self, desc, qt_banks, record_list, parity_fail, schedule):
        """A JPEG frame; reports of the schedule before its start are taken first, the others after it."""
        desc = FrameDesc.from_dict(desc)
        schedule.take(self, -2)
        frame_num = self.start_frame()
        schedule.take(self, float("inf"))
        self.select_set(desc)
        self.counting = desc.adapt
        result = FrameResult(frame_num, table_set=self.current, chroma=desc.chroma, set_id=self.set_id)

        parsed = records.parse_stream(records.beat_stream(record_list))
        if not parsed or not parsed[0].sof:
            raise ValueError("a frame starts with a start-of-frame record")
        if any(record.sof for record in parsed[1:]):
            raise ValueError("records of the next frame were passed; split them with records.split_frames")

        reason = self.check_frame(desc, result)
        if reason is not None:
            result.rejected = True
            result.events["REJECT"] = 1
            result.events["EXTRA_REC"] = len(parsed)
            return result
        if parity_fail is not None and self.current.name == "default":
            raise ValueError("the default set cannot fail parity")

        qtables = tuple(tuple(int(entry) for entry in qt_banks[desc.qbank][table]) for table in (0, 1))
        for table in qtables:
            if len(table) != 64 or not all(1 <= entry <= 255 for entry in table):
                raise ValueError("quantization tables hold 64 entries of 1 to 255")
        result.qtables = qtables
        columns, rows = records.mcu_grid(desc.width, desc.height, desc.chroma)
        result.columns, result.rows = columns, rows

        result.packets.append((tuser(PKT_JPEG_HEADER, frame_num, 0),
                               frame_header(desc, qtables, self.current, columns)))

        jobs, log, cut_short, records_end = self.intake(parsed, columns, rows, desc.chroma)
        abort_position = self.code_jobs(desc, qtables, jobs, columns, rows, result, parity_fail)

        record_events = Counter()
        for entry in log:
            record_events.update(entry.events)
        if cut_short:
            record_events["CUT_SHORT"] += 1
        if abort_position is None:
            for name in RECORD_EVENTS:
                result.events[name] = record_events[name]
            result.events["FRAME_DONE"] = 1
        else:
            self.abort_events(result, log, abort_position, cut_short, records_end, len(jobs))

        if desc.adapt:
            self.build(result)
        return result

    def build(self, result):
        """The table build at the end of a frame with ADAPT set, into the back half."""
        if self.current.name == "default":
            back_half = 1 - self.last_built_half
        else:
            back_half = 1 - int(self.current.name[-1])
        self.last_built_half = back_half
        self.pending = huffman.build_set(self.histogram, f"half{back_half}")
        result.built_set = self.pending
        self.histogram = self.empty_histogram()
        result.events["BUILD_DONE"] = 1

    def code_jobs(self, desc, qtables, jobs, columns, rows, result, parity_fail):
        """Run the guard, symbols and packer over every job; returns the abort position or None."""
        components = [plane for plane, _, _ in records.block_layout(desc.chroma)]

        for slice_index, first_row in enumerate(range(0, rows, desc.rows_per_slice)):
            slice_rows = min(desc.rows_per_slice, rows - first_row)
            slice_mcus = slice_rows * columns
            spare = desc.budget - ROW_END_RESERVE * slice_rows
            packer = Packer()
            data_after = []
            allowances = []

            for j in range(slice_mcus):
                position = first_row * columns + j
                if position % columns == 0:
                    predictors = {"Y": 0, "Cb": 0, "Cr": 0}
                committed = (data_after[j - 2] if j >= 2 else 0) + (allowances[j - 1] if j >= 1 else 0)
                kind, symbols, after, quantized = self.decide(
                    jobs[position], qtables, components, predictors, committed, spare,
                    slice_mcus - j, result.fb_current)
                bits = symbol_bits(symbols, self.current)
                result.mcu_kinds.append(kind)
                result.mcu_bits.append(bits)
                if kind == MCU_FALLBACK:
                    result.events["FALLBACK"] += 1
                    result.fallback_mcus.append((position % columns, position // columns))

                if not self.pack(packer, symbols, parity_fail):
                    packer.pad()
                    packer.marker(0xD9)
                    result.packets.append((tuser(PKT_JPEG_SLICE, result.frame_num, slice_index),
                                           bytes(packer.data)))
                    result.aborted = True
                    result.abort_position = position
                    result.events["PARITY"] = 1
                    self.parity_pending = True
                    return position

                result.quantized.append(self.coded_coefficients(quantized, kind, components, predictors))
                predictors = after
                data_after.append(packer.data_bits)
                allowances.append(allowance(bits))

                if position % columns == columns - 1:
                    row = position // columns
                    packer.pad()
                    packer.marker(0xD9 if row == rows - 1 else 0xD0 + (row % 8))

            first = first_row * columns
            result.slice_bits.append(sum(result.mcu_bits[first:first + slice_mcus]))
            result.packets.append((tuser(PKT_JPEG_SLICE, result.frame_num, slice_index), bytes(packer.data)))
        return None

    def decide(self, job, qtables, components, predictors, committed, spare, left, fallback_bound):
        """The rate guard for one MCU: (kind, symbols, predictors after, quantized blocks)."""
        if job.blocks is None:
            symbols, after = mcu_symbols(None, components, predictors, MCU_FILL)
            return MCU_FILL, symbols, after, None

        coefficients = dct.fdct_int_blocks(np.stack(job.blocks))
        quantized = [
            dct.quantize_blocks(block, qtables[int(component != "Y")]).reshape(64)
            for block, component in zip(coefficients, components)
        ]
        if spare - committed >= left * fallback_bound:
            symbols, after = mcu_symbols(quantized, components, predictors, MCU_CODED)
            coded = allowance(symbol_bits(symbols, self.current))
            if committed + coded + (left - 1) * fallback_bound <= spare:
                return MCU_CODED, symbols, after, quantized
        symbols, after = mcu_symbols(quantized, components, predictors, MCU_FALLBACK)
        return MCU_FALLBACK, symbols, after, quantized

    def pack(self, packer, symbols, parity_fail):
        """Look up, count and pack the symbols of one MCU; False when a look-up fails parity."""
        for symbol in symbols:
            if parity_fail is not None and (symbol.table, symbol.value) == tuple(parity_fail):
                return False
            code, length = self.current[symbol.table].lookup(symbol.value)
            if self.counting:
                counts = self.histogram[symbol.table]
                counts[symbol.value] = min(counts[symbol.value] + 1, huffman.HIST_SATURATE)
            packer.put((code << symbol.extra_len) | symbol.extra, length + symbol.extra_len)
        return True

    @staticmethod
    def coded_coefficients(quantized, kind, components, predictors):
        """Coefficients a decoder reconstructs for the MCU, natural order per block.

        A fallback keeps each block's DC, and a fill repeats the predicted DC.
        """
        blocks = []
        for index, component in enumerate(components):
            block = np.zeros(64, dtype=np.int64)
            if kind == MCU_CODED:
                block[:] = quantized[index]
            elif kind == MCU_FALLBACK:
                block[0] = quantized[index][0]
            else:
                block[0] = predictors[component]
            blocks.append(block)
        return blocks

    def abort_events(self, result, log, abort_position, cut_short, records_end, total_jobs):
        """Intake events of an aborted frame.

        The record that issued the failing MCU's job and every record before it
        are certain. A later record may reach the intake before or after the
        abort, so a prefix of them is handled as usual and the rest discarded
        with EXTRA_REC. events holds the case of an abort seen at once,
        event_ranges every case.
        """
        issuing = next((index for index, entry in enumerate(log) if entry.jobs_after > abort_position), None)
        certain = log if issuing is None else log[:issuing + 1]
        uncertain = log[len(certain):]
        failing_in_fills = abort_position >= records_end

        outcomes = []
        for handled in range(len(uncertain) + 1):
            counts = Counter()
            for entry in certain + uncertain[:handled]:
                counts.update(entry.events)
            counts["EXTRA_REC"] += len(uncertain) - handled
            if failing_in_fills:
                counts["CUT_SHORT"] += 1
            outcomes.append(counts)
            if cut_short and not failing_in_fills and handled == len(uncertain):
                late = Counter(counts)
                late["CUT_SHORT"] += 1
                outcomes.append(late)
        nominal = outcomes[0]
        for name in RECORD_EVENTS:
            result.events[name] = nominal[name]
            values = [outcome[name] for outcome in outcomes]
            result.event_ranges[name] = (min(values), max(values))

        # jv_md may decide up to three more MCUs before the abort reaches it
        remaining = total_jobs - abort_position - 1
        low = result.events["FALLBACK"]
        result.event_ranges["FALLBACK"] = (low, low + min(3, remaining))
