"""Link mode of jv_venc: records, predictions, the mode decision with its rate guard, and the packets."""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from . import dct, huffman, records
from .encoder import (RECORD_EVENTS, REF_MAP_ROWS, FrameResult, IntakeRecord, Job, Symbol, block_symbols, extra_bits,
                      symbol_bits, tuser)
from .link_intra import LUMA_BLOCKS, code_block, intra_candidate
from .recovery import ReportSchedule
from .regs import MODE_LINK

MB_SKIP = 0
MB_INTER = 1
MB_INTRA = 2
MB_FALLBACK = 3
TYPE_NAMES = ("skip", "inter", "intra", "fallback")

SIDE_MODE = 4
SIDE_VECTOR = 8

PKT_LINK_HEADER = 2
PKT_LINK_SLICE = 3
SYNC = bytes((0x4A, 0x56))
KIND_HEADER = 0x00
KIND_SLICE = 0x01

SLICE_HEADER_BYTES = 8
SLICE_TRAILER_BYTES = 8
# header, trailer and padding of a slice packet
SLICE_RESERVE = 8 * (SLICE_HEADER_BYTES + SLICE_TRAILER_BYTES) + 7
COST_SCALE = 16

SAMPLE_BEATS = 72
RECORD_BEATS = 1 + SAMPLE_BEATS
PLANE_NAMES = ("Y", "Cb", "Cr")

MAX_WIDTH = 4096
MAX_HEIGHT = 2176

# order of the code lengths in the frame header
LENGTH_ORDER = (
    (huffman.TABLE_DC_LUMA, huffman.DC_ALPHABET),
    (huffman.TABLE_AC_LUMA, tuple(sorted(huffman.AC_ALPHABET))),
    (huffman.TABLE_DC_CHROMA, huffman.DC_ALPHABET),
    (huffman.TABLE_AC_CHROMA, tuple(sorted(huffman.AC_ALPHABET))),
    (huffman.TABLE_SIDE, huffman.SIDE_ALPHABET),
)


@dataclass
class LinkDesc:
    """The shadowed descriptor fields of a link frame.

    Built from the encoder's descriptor dict, which adds to the JPEG keys
    'lambda', 'vrange_horizontal', 'vrange_vertical', 'refresh' (the band
    width W), 'ref_base0', 'ref_base1', 'ref_stride' and 'ref_chroma'
    (register values, 0 when absent).
    """

    chroma: int
    adapt: bool
    qbank: int
    width: int
    height: int
    rows_per_slice: int
    budget: int
    lambda_weight: int = 0
    range_x: int = 0
    range_y: int = 0
    ref_base: tuple = (0, 0)
    ref_stride: int = 0
    ref_chroma: int = 0
    refresh: int = 0

    @classmethod
    def from_dict(cls, desc):
        return cls(
            chroma=records.chroma_code(desc["chroma"]),
            adapt=bool(desc["adapt"]),
            qbank=int(desc["qbank"]),
            width=int(desc["width"]),
            height=int(desc["height"]),
            rows_per_slice=int(desc["rows_per_slice"]),
            budget=int(desc["budget"]),
            lambda_weight=int(desc.get("lambda", 0)) & 0xFFFF,
            range_x=int(desc.get("vrange_horizontal", 0)) & 0xFF,
            range_y=int(desc.get("vrange_vertical", 0)) & 0xFF,
            ref_base=(int(desc.get("ref_base0", 0)), int(desc.get("ref_base1", 0))),
            ref_stride=int(desc.get("ref_stride", 0)) & 0xFFFFFF00,
            ref_chroma=int(desc.get("ref_chroma", 0)) & 0xFFFFFF80,
            refresh=int(desc.get("refresh", 0)) & 0xFF,
        )


@dataclass
class MbDecision:
    """The mode decision of one MB.

    costs and candidate_bits hold J and b of every candidate of the MB by
    type value. allowed names the candidates that the guard allowed; it is
    empty when the guard forced the fallback (forced). fallback_event is
    True where EVENT.FALLBACK is raised. mv is the record's vector, mvd the
    vector difference that an inter MB codes, and modes the intra candidate's
    luma modes. A position after the end of its slice is dropped and has no
    type, bits or reconstruction. skip_ok and inter_ok are the MB's region
    checks against the reference map, table_set names the set whose lengths
    it was decided with, and symbols lists its symbols in coding order.
    """

    x: int
    y: int
    mb_type: int
    bits: int
    distortion: int = 0
    costs: dict = field(default_factory=dict)
    candidate_bits: dict = field(default_factory=dict)
    allowed: tuple = ()
    modes: tuple | None = None
    mv: tuple = (0, 0)
    mvd: tuple = (0, 0)
    forced: bool = False
    fallback_event: bool = False
    dropped: bool = False
    skip_ok: bool = True
    inter_ok: bool = True
    table_set: str = ""
    symbols: list = field(default_factory=list)

    @property
    def type_name(self):
        return "drop" if self.dropped else TYPE_NAMES[self.mb_type]


@dataclass
class SliceOutcome:
    """What became of one slice of a link frame.

    coded is the number of MBs taken from records, from the slice's first MB
    on; the slice ended early when it is below size. whole_mbs counts the MBs
    whose symbols all left in the packet, fewer than coded when a look-up
    failed parity at MB parity_at. set_id is the identifier in its header.
    """

    index: int
    first: int
    size: int
    coded: int
    set_id: int = 0
    whole_mbs: int = 0
    parity_at: int | None = None
    bits: int = 0

    @property
    def kind(self):
        if self.parity_at is not None:
            return "parity"
        if self.coded == self.size:
            return "whole"
        return "ended" if self.coded else "empty"

    def positions(self):
        return range(self.first, self.first + self.size)

    def rows(self, columns):
        return range(self.first // columns, (self.first + self.size - 1) // columns + 1)


@dataclass
class Candidate:
    mb_type: int
    symbols: list
    bits: int
    reconstruction: dict
    distortion: int
    cost: int = 0
    quantized: list | None = None
    modes: tuple | None = None


# records and predictions

def mb_parts(planes, mb_x, mb_y):
    """(Y 16x16, Cb 8x8, Cr 8x8) of an MB from whole-frame planes, or the parts themselves."""
    if isinstance(planes, dict):
        planes = tuple(planes[name] for name in PLANE_NAMES)
    luma, cb, cr = (np.asarray(plane) for plane in planes)
    if luma.shape == (16, 16) and cb.shape == (8, 8) and cr.shape == (8, 8):
        return luma, cb, cr
    return (
        luma[16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16],
        cb[8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8],
        cr[8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8],
    )


def predict(ref_planes, mb_x, mb_y, mv):
    """The prediction of MB (mb_x, mb_y) for vector mv = (mv_x, mv_y) in luma samples.

    ref_planes holds whole-MB planes Y, Cb and Cr. Samples outside the
    reference are clamped to its edge, chroma with the vector shifted right
    by one (arithmetic), as section "Record and prediction" of the
    specification gives it. Returns (y16x16, cb8x8, cr8x8) as uint8 arrays.
    """
    mv_x, mv_y = (int(value) for value in mv)
    luma = np.asarray(ref_planes["Y"])
    if luma.shape[0] % 16 or luma.shape[1] % 16:
        raise ValueError("the reference covers whole MBs")
    parts = [tile(luma, 16, 16 * mb_x + mv_x, 16 * mb_y + mv_y)]
    for name in ("Cb", "Cr"):
        plane = np.asarray(ref_planes[name])
        if plane.shape != (luma.shape[0] // 2, luma.shape[1] // 2):
            raise ValueError("chroma planes are half the luma plane in each direction")
        parts.append(tile(plane, 8, 8 * mb_x + (mv_x >> 1), 8 * mb_y + (mv_y >> 1)))
    return tuple(part.astype(np.uint8) for part in parts)


def tile(plane, size, left, top):
    columns = np.clip(left + np.arange(size), 0, plane.shape[1] - 1)
    rows = np.clip(top + np.arange(size), 0, plane.shape[0] - 1)
    return plane[np.ix_(rows, columns)]


def make_link_record(src_planes, pred_planes, coloc_planes, mb_x, mb_y, sof, mv):
    """A well-formed 73-beat link record of MB (mb_x, mb_y).

    Each of src_planes, pred_planes and coloc_planes is either whole-frame
    planes (a dict with Y, Cb and Cr) from which the MB's tile is taken, or
    the MB's own (y16x16, cb8x8, cr8x8) as predict() returns them. The
    header carries sof and the vector mv = (mv_x, mv_y).
    """
    mv_x, mv_y = (int(value) for value in mv)
    beats = [records.header_beat(mb_x, mb_y, sof, mv_x, mv_y)]
    for planes in (src_planes, pred_planes, coloc_planes):
        for part in mb_parts(planes, mb_x, mb_y):
            beats.extend(records.pack_samples(part))
    return records.Record(mb_x, mb_y, bool(sof), beats, len(beats) - 1)


def frame_records(src_planes, ref_planes, vectors=None):
    """Records of a whole link frame, predictions formed from ref_planes.

    vectors maps (mb_x, mb_y) to a vector, or is a callable of (mb_x, mb_y);
    missing vectors are (0, 0). Without a reference both predictions are 128
    in every sample, which only an intra frame may use.
    """
    rows, columns = (size // 16 for size in np.asarray(src_planes["Y"]).shape)
    flat = (np.full((16, 16), 128, np.uint8), np.full((8, 8), 128, np.uint8), np.full((8, 8), 128, np.uint8))
    result = []
    for mb_y in range(rows):
        for mb_x in range(columns):
            if callable(vectors):
                mv = vectors(mb_x, mb_y)
            else:
                mv = (vectors or {}).get((mb_x, mb_y), (0, 0))
            if ref_planes is None:
                prediction = colocated = flat
            else:
                prediction = predict(ref_planes, mb_x, mb_y, mv)
                colocated = predict(ref_planes, mb_x, mb_y, (0, 0))
            result.append(make_link_record(src_planes, prediction, colocated, mb_x, mb_y,
                                           mb_x == 0 and mb_y == 0, mv))
    return result


def unpack_record(beats):
    """(source, prediction, co-located, vector) of a whole link record, planes as dicts."""
    parts = []
    for index in range(3):
        first = 1 + 24 * index
        parts.append({
            "Y": records.unpack_samples(beats[first:first + 16], 16, 16).astype(np.int64),
            "Cb": records.unpack_samples(beats[first + 16:first + 20], 8, 8).astype(np.int64),
            "Cr": records.unpack_samples(beats[first + 20:first + 24], 8, 8).astype(np.int64),
        })
    return parts[0], parts[1], parts[2], records.parse_vector(beats[0])


def blocks_of(planes):
    """The six 8x8 blocks of an MB in coding order."""
    luma = [planes["Y"][row:row + 8, column:column + 8] for row, column in LUMA_BLOCKS]
    return luma + [planes["Cb"], planes["Cr"]]


def planes_of(blocks):
    luma = np.zeros((16, 16), dtype=np.int64)
    for (row, column), block in zip(LUMA_BLOCKS, blocks[:4]):
        luma[row:row + 8, column:column + 8] = block
    return {"Y": luma, "Cb": np.asarray(blocks[4]), "Cr": np.asarray(blocks[5])}


def squared_error(source, rebuilt):
    return sum(int(((source[name] - rebuilt[name]) ** 2).sum()) for name in PLANE_NAMES)


# table sets

def fallback_bound(table_set):
    """F of a table set: the exact cost of the most expensive fallback MB."""
    luma = huffman.block_fallback_bits(table_set[huffman.TABLE_DC_LUMA], table_set[huffman.TABLE_AC_LUMA])
    chroma = huffman.block_fallback_bits(table_set[huffman.TABLE_DC_CHROMA], table_set[huffman.TABLE_AC_CHROMA])
    return table_set[huffman.TABLE_SIDE].length[MB_FALLBACK] + 4 * luma + 2 * chroma


def code_lengths(table_set):
    """The 412 code-length bytes of a frame header."""
    return bytes(table_set[table].length[symbol] for table, alphabet in LENGTH_ORDER for symbol in alphabet)


# syntax

def block_tables(index):
    if index < 4:
        return huffman.TABLE_DC_LUMA, huffman.TABLE_AC_LUMA
    return huffman.TABLE_DC_CHROMA, huffman.TABLE_AC_CHROMA


def mb_symbols(mb_type, quantized=None, modes=None, mvd=None):
    """Symbols of an MB; quantized holds six 8x8 blocks in natural order."""
    symbols = [Symbol(huffman.TABLE_SIDE, mb_type)]
    if mb_type == MB_SKIP:
        return symbols
    if mb_type == MB_INTER:
        for component in mvd:
            category, extra = extra_bits(int(component))
            symbols.append(Symbol(huffman.TABLE_SIDE, SIDE_VECTOR + category, extra, category))
    if mb_type == MB_INTRA:
        symbols += [Symbol(huffman.TABLE_SIDE, SIDE_MODE + mode) for mode in modes]
    for index in range(6):
        dc_table, ac_table = block_tables(index)
        # the predictor is 0, so q(0) itself is coded
        block = np.asarray(quantized[index]).reshape(64)
        symbols += block_symbols(block, 0, dc_table, ac_table, mb_type != MB_FALLBACK)
    return symbols


def vector_allowed(desc, mv):
    return abs(mv[0]) <= desc.range_x and abs(mv[1]) <= desc.range_y


# candidates

def residual_candidate(source, prediction, qtables, dc_only=False):
    """(quantized blocks, reconstruction) of the six blocks against one prediction."""
    blocks = np.stack(blocks_of(source))
    predicted = np.stack(blocks_of(prediction))
    luma, luma_rebuilt = code_block(blocks[:4], predicted[:4], qtables[0], dc_only)
    chroma, chroma_rebuilt = code_block(blocks[4:], predicted[4:], qtables[1], dc_only)
    return list(luma) + list(chroma), planes_of(list(luma_rebuilt) + list(chroma_rebuilt))


def region_rows(mb_y, mv_y, rows):
    """MB rows of the reference that the luma prediction of an MB in row mb_y reads."""
    last = 16 * rows - 1
    top = min(max(16 * mb_y + mv_y, 0), last) // 16
    bottom = min(max(16 * mb_y + 15 + mv_y, 0), last) // 16
    return range(top, bottom + 1)


def region_checks(valid, mb_y, mv, rows, recovery=None, mb_x=0, columns=0):
    """(skip passes, inter passes) against the reference map valid, one flag per MB row.

    With recovery (recovery.Recovery of the frame being coded) the column
    rule of the refresh band applies as well.
    """
    skip_ok = bool(valid[mb_y])
    inter_ok = all(valid[row] for row in region_rows(mb_y, mv[1], rows))
    if recovery is not None:
        skip_ok = skip_ok and recovery.column_allowed(mb_x, 0, columns)
        inter_ok = inter_ok and recovery.column_allowed(mb_x, mv[0], columns)
    return skip_ok, inter_ok


def candidates(job, table_set, desc, qtables, frame_planes, mb_x, mb_y, top_ok, intra_frame, predictor,
               checks=(True, True), left_ok=None):
    """Every candidate of an MB with its b, D and J; checks are the region checks of skip and inter.

    left_ok says whether intra may use the samples of the MB to the left
    (column above 0 and the left rule), mb_x > 0 when not given.
    """
    source, prediction, colocated, mv = job.blocks
    skip_ok, inter_ok = checks
    found = []

    if not intra_frame:
        if skip_ok:
            found.append(Candidate(MB_SKIP, mb_symbols(MB_SKIP), 0, colocated, 0))
        if inter_ok and vector_allowed(desc, mv):
            quantized, rebuilt = residual_candidate(source, prediction, qtables)
            mvd = (mv[0] - predictor[0], mv[1] - predictor[1])
            found.append(Candidate(MB_INTER, mb_symbols(MB_INTER, quantized, mvd=mvd), 0, rebuilt, 0,
                                   quantized=quantized))

    modes, quantized, rebuilt = intra_candidate(source, frame_planes, mb_x, mb_y, top_ok, qtables, left_ok)
    found.append(Candidate(MB_INTRA, mb_symbols(MB_INTRA, quantized, modes=modes), 0, rebuilt, 0,
                           quantized=quantized, modes=modes))

    flat = {"Y": np.full((16, 16), 128), "Cb": np.full((8, 8), 128), "Cr": np.full((8, 8), 128)}
    quantized, rebuilt = residual_candidate(source, flat, qtables, dc_only=True)
    found.append(Candidate(MB_FALLBACK, mb_symbols(MB_FALLBACK, quantized), 0, rebuilt, 0, quantized=quantized))

    for candidate in found:
        candidate.bits = symbol_bits(candidate.symbols, table_set)
        candidate.distortion = squared_error(source, candidate.reconstruction)
        candidate.cost = COST_SCALE * candidate.distortion + desc.lambda_weight * candidate.bits
    return found


def decide(found, spare, used, left, bound):
    """The guard and the choice: (chosen candidate, allowed types, forced, fallback event)."""
    by_type = {candidate.mb_type: candidate for candidate in found}
    if spare - used < left * bound:
        return by_type[MB_FALLBACK], (), True, True
    allowed = [candidate for candidate in found if used + candidate.bits + (left - 1) * bound <= spare]
    chosen = min(allowed, key=lambda candidate: (candidate.cost, candidate.mb_type))
    intra_allowed = any(candidate.mb_type == MB_INTRA for candidate in allowed)
    event = chosen.mb_type == MB_FALLBACK and not intra_allowed
    return chosen, tuple(candidate.mb_type for candidate in allowed), False, event


# packets

def crc_table_entries():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0xEDB88320 if value & 1 else 0)
        table.append(value)
    return table


CRC_TABLE = crc_table_entries()


def crc32(data):
    """CRC-32 with the reflected polynomial 0xEDB88320, initial value and final complement all ones."""
    value = 0xFFFFFFFF
    for byte in data:
        value = (value >> 8) ^ CRC_TABLE[(value ^ byte) & 0xFF]
    return value ^ 0xFFFFFFFF


def with_crc(body):
    return bytes(body) + crc32(body).to_bytes(4, "big")


def left_map(left_open):
    """The left map of a frame header: bit 7 - (x mod 8) of byte x // 8 set when column x has its left samples."""
    data = bytearray((len(left_open) + 7) // 8)
    for column, available in enumerate(left_open):
        if available:
            data[column // 8] |= 0x80 >> (column % 8)
    return bytes(data)


def header_packet(frame_num, desc, qtables, set_id, table_set, carry, left_open):
    body = bytearray(SYNC + bytes((KIND_HEADER,)))
    body += frame_num.to_bytes(2, "big")
    body += desc.width.to_bytes(2, "big") + desc.height.to_bytes(2, "big")
    body += desc.rows_per_slice.to_bytes(2, "big")
    for table in qtables:
        body += bytes(table[k] for k in dct.ZIGZAG)
    body += bytes((set_id, int(carry)))
    if carry:
        body += code_lengths(table_set)
    body += left_map(left_open)
    return with_crc(body)


class LinkPacker:
    """Bit packer of one slice's MB data: no stuffing, ones padding."""

    def __init__(self):
        self.data = bytearray()
        self.accumulator = 0
        self.filled = 0
        self.bits = 0

    def put(self, value, length):
        self.accumulator = (self.accumulator << length) | (value & ((1 << length) - 1))
        self.filled += length
        self.bits += length
        while self.filled >= 8:
            self.filled -= 8
            self.data.append((self.accumulator >> self.filled) & 0xFF)
        self.accumulator &= (1 << self.filled) - 1

    def close(self, frame_num, slice_index, set_id):
        """The slice packet: header, data padded with ones, data length and CRC."""
        if self.filled:
            pad = 8 - self.filled
            self.put((1 << pad) - 1, pad)
        body = bytearray(SYNC + bytes((KIND_SLICE,)))
        body += frame_num.to_bytes(2, "big") + slice_index.to_bytes(2, "big") + bytes((set_id,))
        body += self.data + len(self.data).to_bytes(4, "big")
        return with_crc(body)


def parity_entries(parity_fail):
    """Entries (table, symbol) that fail parity, from one entry or a collection of them."""
    if parity_fail is None:
        return frozenset()
    items = tuple(parity_fail)
    if len(items) == 2 and all(isinstance(item, (int, np.integer)) for item in items):
        return frozenset({(int(items[0]), int(items[1]))})
    return frozenset((int(table), int(symbol)) for table, symbol in items)


def pack(packer, symbols, table_set, failing=frozenset()):
    """Look up and pack the symbols of one MB; the index of the first look-up that fails parity, or None."""
    for index, symbol in enumerate(symbols):
        if (symbol.table, symbol.value) in failing:
            return index
        code, length = table_set[symbol.table].lookup(symbol.value)
        packer.put((code << symbol.extra_len) | symbol.extra, length + symbol.extra_len)
    return None


def count_symbols(state, symbols):
    if not state.counting:
        return
    for symbol in symbols:
        counts = state.histogram[symbol.table]
        counts[symbol.value] = min(counts[symbol.value] + 1, huffman.HIST_SATURATE)


# frames

def check_frame(state, desc, qtables, result):
    """Rejection reasons of the specification, section "Frame-start check"."""
    result.fb_current = fallback_bound(state.current)
    result.fb_default = fallback_bound(huffman.DEFAULT_SET)
    result.fb_bound = max(result.fb_current, result.fb_default)
    if desc.chroma != records.CHROMA_420:
        return "chroma"
    if min(min(table) for table in qtables) < 2:
        return "quantization entry"
    if not (1 <= desc.width <= MAX_WIDTH and 1 <= desc.height <= MAX_HEIGHT):
        return "size"
    if desc.rows_per_slice == 0:
        return "slice rows"
    columns, rows = records.mcu_grid(desc.width, desc.height, records.CHROMA_420)
    rows_max = min(desc.rows_per_slice, rows)
    if desc.budget < SLICE_RESERVE + rows_max * columns * result.fb_bound:
        return "budget"
    return None


@dataclass
class LinkIntake:
    """A link frame's records as jv_mbuf takes them.

    blocks maps each position taken from a record to (source, prediction,
    co-located, vector); coded counts the MBs taken in each slice, always
    from the slice's first MB on. log holds one IntakeRecord per record.
    """

    blocks: dict
    coded: list
    events: Counter
    log: list
    cut_short: bool


def link_intake(parsed, columns, rows, rows_per_slice):
    """Record handling of the specification, section "Errors in the link mode"."""
    total = columns * rows
    slice_size = rows_per_slice * columns
    slice_count = -(-rows // rows_per_slice)
    blocks = {}
    log = []
    position = 0
    ended_at = None

    def slice_end(index):
        return min((index + 1) * slice_size, total)

    def end_slice():
        # the open slice ends after the MB before the next position
        nonlocal position, ended_at
        ended_at = position
        position = slice_end(position // slice_size)

    def take(record, events):
        nonlocal position
        if len(record.beats) < RECORD_BEATS:
            events["SHORT_REC"] += 1
            end_slice()
        elif len(record.beats) > RECORD_BEATS:
            events["LONG_REC"] += 1
            end_slice()
        else:
            blocks[position] = unpack_record(record.beats)
            position += 1

    for record in parsed:
        events = Counter()
        address = record.mcu_y * columns + record.mcu_x
        inside = record.mcu_x < columns and record.mcu_y < rows
        if position >= total:
            events["EXTRA_REC"] += 1
        elif inside and address == position:
            take(record, events)
        elif inside and address > position:
            events["ORDER"] += 1
            open_slice, record_slice = position // slice_size, address // slice_size
            end_slice()
            if record_slice > open_slice and address == record_slice * slice_size:
                position = address
                take(record, events)
            elif record_slice > open_slice:
                position = slice_end(record_slice)
        elif not (inside and ended_at is not None and ended_at <= address < position):
            events["ORDER"] += 1
        log.append(IntakeRecord(events, position))

    coded = []
    for index in range(slice_count):
        first = index * slice_size
        count = sum(1 for taken in range(first, slice_end(index)) if taken in blocks)
        if any(taken not in blocks for taken in range(first, first + count)):
            raise AssertionError(f"slice {index}: the taken MBs are not a prefix of the slice")
        coded.append(count)
    cut_short = position < total
    events = Counter()
    for entry in log:
        events.update(entry.events)
    if cut_short:
        events["CUT_SHORT"] += 1
    return LinkIntake(blocks, coded, events, log, cut_short)


def mark_rows(state, rows):
    """MB rows marked pending invalid; they leave the map at the next accepted link frame start."""
    state.pending_rows.update(int(row) for row in rows)


def encode_frame(state, desc, qt_banks, record_list, parity_fail=None, default_from=None, lost_rows=(), reports=None):
    """Code one link frame (descriptor mode 1) with the cross-frame state of an encoder.Encoder.

    record_list holds the frame's 73-beat records (make_link_record), the
    first with sof set. Returns an encoder.FrameResult whose packets are
    (TUSER, bytes), the frame header first and then one per slice, and which
    also holds reconstruction, decisions, slices (SliceOutcome), written
    (per position, whether the MB goes to the reference buffer), slice_bits
    and events.

    parity_fail names the entries (table, symbol) of the frame's table set
    whose stored parity is wrong, one entry or a collection. When the frame
    header carries the code lengths, the header reads them and the frame
    ends after it. Otherwise every look-up of such an entry in a slice that
    uses the frame's set fails and truncates that slice. Which later slice
    first uses the default set depends on the timing of the pipeline, so the
    caller gives it as default_from, the slice index, for example from the
    block's slice headers; it must come after the first failing slice.
    lost_rows are MB rows marked by write error responses during the frame.

    reports (a recovery.ReportSchedule or a list of (point, report)) are
    loss reports taken at exact points of the frame: before its verdict,
    after it, before the decision of a given MB, or after the last one. The
    lost-header rule puts every slice whose first MB is decided while it is
    in force on the default set (identifier 0).
    """
    desc = LinkDesc.from_dict(desc)
    schedule = reports if isinstance(reports, ReportSchedule) else ReportSchedule(reports or ())
    schedule.take(state, -2)
    frame_num = state.start_frame()
    state.select_set(desc)
    state.counting = desc.adapt
    result = FrameResult(frame_num, table_set=state.current, chroma=desc.chroma, mode=MODE_LINK,
                         set_id=state.set_id)

    parsed = records.parse_stream(records.beat_stream(record_list))
    if not parsed or not parsed[0].sof:
        raise ValueError("a frame starts with a start-of-frame record")
    if any(record.sof for record in parsed[1:]):
        raise ValueError("records of the next frame were passed; split them with records.split_frames")
    qtables = tuple(tuple(int(entry) for entry in qt_banks[desc.qbank][table]) for table in (0, 1))
    for table in qtables:
        if len(table) != 64 or not all(1 <= entry <= 255 for entry in table):
            raise ValueError("quantization tables hold 64 entries of 1 to 255")

    reason = check_frame(state, desc, qtables, result)
    if reason is not None:
        result.rejected = True
        result.events["REJECT"] = 1
        result.events["EXTRA_REC"] = len(parsed)
        finish_reports(state, schedule, result)
        return result
    failing = parity_entries(parity_fail)
    if failing and state.current.name == "default":
        raise ValueError("the default set cannot fail parity")

    # cross-frame state of an accepted frame
    size = (desc.width, desc.height)
    result.intra_frame = state.intra_request or state.link_size != size
    state.intra_request = False
    state.link_size = size
    state.ref_buf = 1 - state.ref_buf if state.ref_written else 0
    state.ref_written = True
    result.ref_buf = state.ref_buf
    result.lost_header_in = state.recovery.lost_header
    result.lengths_carried = not state.link_header_carried or state.recovery.lost_header
    state.recovery.lost_header = False
    state.link_header_carried = True
    state.ref_valid = [row not in state.pending_rows for row in range(REF_MAP_ROWS)]
    state.pending_rows = set()
    result.ref_valid = list(state.ref_valid)

    result.qtables = qtables
    columns, rows = records.mcu_grid(desc.width, desc.height, records.CHROMA_420)
    result.columns, result.rows = columns, rows
    result.band = state.recovery.accept(frame_num, rows, columns, desc.rows_per_slice, desc.range_y,
                                        result.intra_frame, desc.refresh)
    result.left_open = state.recovery.left_open_columns(columns)
    header = header_packet(frame_num, desc, qtables, state.set_id, state.current, result.lengths_carried,
                           result.left_open)
    result.packets.append((tuser(PKT_LINK_HEADER, frame_num, 0), header))

    intake = link_intake(parsed, columns, rows, desc.rows_per_slice)
    if result.lengths_carried and failing:
        header_abort(state, desc, result, intake)
        mark_rows(state, lost_rows)
        finish_reports(state, schedule, result)
        return result

    rebuilt = {
        "Y": np.zeros((16 * rows, 16 * columns), dtype=np.int64),
        "Cb": np.zeros((8 * rows, 8 * columns), dtype=np.int64),
        "Cr": np.zeros((8 * rows, 8 * columns), dtype=np.int64),
    }
    code_slices(state, desc, qtables, intake, rebuilt, result, failing, default_from, schedule)
    result.reconstruction = {name: plane.astype(np.uint8) for name, plane in rebuilt.items()}
    for name in RECORD_EVENTS:
        result.events[name] = intake.events[name]
    result.events["FRAME_DONE"] = 1
    state.reference = result.reconstruction

    marked = set()
    for outcome in result.slices:
        if outcome.kind != "whole":
            marked.update(outcome.rows(columns))
    result.marked_rows = sorted(marked)
    mark_rows(state, marked)
    mark_rows(state, lost_rows)
    if result.events["PARITY"]:
        # the default set is current from the next frame start, as after any parity error
        state.parity_pending = True

    if desc.adapt:
        state.build(result)
    finish_reports(state, schedule, result)
    return result


def finish_reports(state, schedule, result):
    """Take the reports left for the end of the frame and gather every outcome and event."""
    schedule.take(state, float("inf"))
    result.loss_outcomes = list(schedule.outcomes)
    for name, count in schedule.events().items():
        result.events[name] += count


def header_abort(state, desc, result, intake):
    """A frame whose header failed parity while reading the code lengths: no slice packet follows.

    The records that reached the intake before the abort are handled as
    usual and the rest are discarded with EXTRA_REC, so record events are
    ranges; events holds the case of an abort seen at once.
    """
    result.aborted = True
    result.events["PARITY"] = 1
    log = intake.log
    outcomes = []
    for handled in range(len(log) + 1):
        counts = Counter()
        for entry in log[:handled]:
            counts.update(entry.events)
        counts["EXTRA_REC"] += len(log) - handled
        outcomes.append(counts)
        if handled == len(log) and intake.cut_short:
            late = Counter(counts)
            late["CUT_SHORT"] += 1
            outcomes.append(late)
    for name in RECORD_EVENTS:
        values = [outcome[name] for outcome in outcomes]
        result.events[name] = outcomes[0][name]
        result.event_ranges[name] = (min(values), max(values))
    result.event_ranges["FALLBACK"] = (0, len(intake.blocks))
    state.intra_request = True
    state.parity_pending = True
    state.reference = None
    if desc.adapt:
        state.build(result)


def code_slices(state, desc, qtables, intake, rebuilt, result, failing, default_from, schedule):
    """Decide, pack and reconstruct every MB taken from a record, taking scheduled reports between them."""
    columns, rows = result.columns, result.rows
    spare = desc.budget - SLICE_RESERVE
    frame_set, frame_id = state.current, state.set_id
    recovery = state.recovery
    first_failure = None
    lost_header_slices = False

    for slice_index, first_row in enumerate(range(0, rows, desc.rows_per_slice)):
        schedule.take(state, first_row * columns)
        on_default = default_from is not None and slice_index >= default_from
        if on_default and first_failure is None:
            raise ValueError(f"slice {slice_index} uses the default set, and no earlier slice failed parity")
        # the set is fixed when the slice's first MB is decided
        lost_header_slices = lost_header_slices or recovery.lost_header
        on_default = on_default or lost_header_slices
        table_set = huffman.DEFAULT_SET if on_default else frame_set
        slice_failing = frozenset() if on_default else failing
        bound = fallback_bound(table_set)
        slice_mbs = min(desc.rows_per_slice, rows - first_row) * columns
        outcome = SliceOutcome(slice_index, first_row * columns, slice_mbs, intake.coded[slice_index],
                               0 if on_default else frame_id)
        packer = LinkPacker()
        used = 0
        for j in range(slice_mbs):
            position = first_row * columns + j
            schedule.take(state, position)
            mb_y, mb_x = divmod(position, columns)
            if mb_x == 0:
                predictor = (0, 0)
            if j >= outcome.coded:
                result.decisions.append(MbDecision(mb_x, mb_y, None, 0, dropped=True))
                result.mcu_kinds.append("drop")
                result.mcu_bits.append(0)
                result.quantized.append([np.zeros(64, dtype=np.int64)] * 6)
                result.written.append(False)
                continue

            job = Job(position, intake.blocks[position])
            mv = job.blocks[3]
            checks = region_checks(state.ref_valid, mb_y, mv, rows, recovery, mb_x, columns)
            found = candidates(job, table_set, desc, qtables, rebuilt, mb_x, mb_y, mb_y > first_row,
                               result.intra_frame, predictor, checks, result.left_open[mb_x])
            chosen, allowed, forced, event = decide(found, spare, used, slice_mbs - j, bound)
            intra = next(candidate for candidate in found if candidate.mb_type == MB_INTRA)
            decision = MbDecision(
                mb_x, mb_y, chosen.mb_type, chosen.bits, chosen.distortion,
                costs={candidate.mb_type: candidate.cost for candidate in found},
                candidate_bits={candidate.mb_type: candidate.bits for candidate in found},
                allowed=allowed, modes=intra.modes, mv=mv,
                mvd=(mv[0] - predictor[0], mv[1] - predictor[1]), forced=forced, fallback_event=event,
                skip_ok=checks[0], inter_ok=checks[1], table_set=table_set.name, symbols=chosen.symbols)
            if event:
                result.events["FALLBACK"] += 1
                result.fallback_mcus.append((mb_x, mb_y))
            used += chosen.bits
            result.decisions.append(decision)
            result.mcu_kinds.append(decision.type_name)
            result.mcu_bits.append(chosen.bits)
            count_symbols(state, chosen.symbols)

            if outcome.parity_at is None:
                if pack(packer, chosen.symbols, table_set, slice_failing) is None:
                    outcome.whole_mbs += 1
                else:
                    outcome.parity_at = position
                    result.events["PARITY"] += 1
                    first_failure = slice_index if first_failure is None else first_failure

            quantized = chosen.quantized if chosen.quantized is not None else [np.zeros((8, 8), np.int64)] * 6
            result.quantized.append([np.asarray(block).reshape(64) for block in quantized])
            for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
                area = (slice(size * mb_y, size * mb_y + size), slice(size * mb_x, size * mb_x + size))
                rebuilt[name][area] = chosen.reconstruction[name]
            result.written.append(True)
            predictor = mv if chosen.mb_type == MB_INTER else (0, 0)

        outcome.bits = used
        result.slices.append(outcome)
        result.slice_bits.append(used)
        result.packets.append((tuser(PKT_LINK_SLICE, result.frame_num, slice_index),
                               packer.close(result.frame_num, slice_index, outcome.set_id)))


def reference_writes(result, desc):
    """Bursts of an accepted link frame as (address, beats), in issue order.

    Luma tile then chroma tile of every MB written, in coding order, at the
    addresses of the specification, section "Reference frame in memory";
    beats are 128-bit integers with the first sample in bits 7:0.
    """
    desc = LinkDesc.from_dict(desc)
    base = desc.ref_base[result.ref_buf] << 8
    mask = (1 << 40) - 1
    bursts = []
    for position, written in enumerate(result.written):
        if not written:
            continue
        mb_y, mb_x = divmod(position, result.columns)
        luma, cb, cr = mb_parts(result.reconstruction, mb_x, mb_y)
        bursts.append(((base + mb_y * desc.ref_stride + 256 * mb_x) & mask, records.pack_samples(luma)))
        chroma_address = base + desc.ref_chroma + mb_y * desc.ref_stride // 2 + 128 * mb_x
        bursts.append((chroma_address & mask, records.pack_samples(cb) + records.pack_samples(cr)))
    return bursts
