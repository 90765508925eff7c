"""Link mode of jv_venc: records, predictions, the mode decision with its rate guard, and the packets."""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from . import dct, huffman, records
from .encoder import FrameResult, Symbol, block_symbols, extra_bits, symbol_bits, tuser
from .link_intra import LUMA_BLOCKS, code_block, intra_candidate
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
    'lambda', 'vrange_horizontal', 'vrange_vertical', 'ref_base0',
    'ref_base1', 'ref_stride' and 'ref_chroma' (register values, 0 when
    absent).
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
        )


@dataclass
class MbDecision:
    """The mode decision of one MB.

    costs and candidate_bits hold J and b of every candidate of the MB by
    type value. allowed names the candidates that the guard allowed; it is
    empty when the guard forced the fallback (forced). fallback_event is
    True where EVENT.FALLBACK is raised. mv is the record's vector, mvd the
    vector difference that an inter MB codes, and modes the intra candidate's
    luma modes. A fill MB has type 3 and fill set.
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
    fill: bool = False

    @property
    def type_name(self):
        return "fill" if self.fill else TYPE_NAMES[self.mb_type]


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


def mb_symbols(mb_type, quantized=None, modes=None, mvd=None, fill=False):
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
        if fill:
            symbols += [Symbol(dc_table, 0), Symbol(ac_table, huffman.EOB)]
            continue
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


def candidates(job, state, desc, qtables, frame_planes, mb_x, mb_y, top_ok, intra_frame, predictor):
    """Every candidate of a non-fill MB with its b, D and J."""
    source, prediction, colocated, mv = job.blocks
    table_set = state.current
    found = []

    if not intra_frame:
        found.append(Candidate(MB_SKIP, mb_symbols(MB_SKIP), 0, colocated, 0))
        if vector_allowed(desc, mv):
            quantized, rebuilt = residual_candidate(source, prediction, qtables)
            mvd = (mv[0] - predictor[0], mv[1] - predictor[1])
            found.append(Candidate(MB_INTER, mb_symbols(MB_INTER, quantized, mvd=mvd), 0, rebuilt, 0,
                                   quantized=quantized))

    modes, quantized, rebuilt = intra_candidate(source, frame_planes, mb_x, mb_y, top_ok, qtables)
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


def header_packet(frame_num, desc, qtables, set_id, table_set, carry):
    body = bytearray(SYNC + bytes((KIND_HEADER,)))
    body += frame_num.to_bytes(2, "big")
    body += desc.width.to_bytes(2, "big") + desc.height.to_bytes(2, "big")
    body += desc.rows_per_slice.to_bytes(2, "big")
    for table in qtables:
        body += bytes(table[k] for k in dct.ZIGZAG)
    body += bytes((set_id, int(carry)))
    if carry:
        body += code_lengths(table_set)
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


def pack(state, packer, symbols, parity_fail):
    """Look up, count and pack the symbols of one MB; False when a look-up fails parity."""
    for symbol in symbols:
        if parity_fail is not None and (symbol.table, symbol.value) == tuple(parity_fail):
            return False
        code, length = state.current[symbol.table].lookup(symbol.value)
        if state.counting:
            counts = state.histogram[symbol.table]
            counts[symbol.value] = min(counts[symbol.value] + 1, huffman.HIST_SATURATE)
        packer.put((code << symbol.extra_len) | symbol.extra, length + symbol.extra_len)
    return True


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


def encode_frame(state, desc, qt_banks, record_list, parity_fail=None):
    """Code one link frame (descriptor mode 1) with the cross-frame state of an encoder.Encoder.

    record_list holds the frame's 73-beat records (make_link_record), the
    first with sof set. Returns an encoder.FrameResult whose packets are
    (TUSER, bytes), the frame header first and then one per slice, and which
    also holds reconstruction, decisions, slice_bits and events (see
    FrameResult). In a frame ended by a parity error, the reconstruction holds
    only the MBs before the failing one.
    parity_fail=(table, symbol) makes the first look-up of that entry fail.
    """
    desc_dict = desc
    desc = LinkDesc.from_dict(desc_dict)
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
        return result
    if parity_fail is not None and state.current.name == "default":
        raise ValueError("the default set cannot fail parity")

    # cross-frame state of an accepted frame
    size = (desc.width, desc.height)
    result.intra_frame = state.intra_request or state.link_size != size
    state.intra_request = False
    state.link_size = size
    state.ref_buf = 1 - state.ref_buf if state.ref_written else 0
    state.ref_written = True
    result.ref_buf = state.ref_buf
    result.lengths_carried = not state.link_header_carried
    state.link_header_carried = True

    result.qtables = qtables
    columns, rows = records.mcu_grid(desc.width, desc.height, records.CHROMA_420)
    result.columns, result.rows = columns, rows
    header = header_packet(frame_num, desc, qtables, state.set_id, state.current, result.lengths_carried)
    result.packets.append((tuser(PKT_LINK_HEADER, frame_num, 0), header))

    jobs, log, cut_short, records_end = state.intake(parsed, columns, rows, desc.chroma, RECORD_BEATS,
                                                     unpack_record)
    rebuilt = {
        "Y": np.zeros((16 * rows, 16 * columns), dtype=np.int64),
        "Cb": np.zeros((8 * rows, 8 * columns), dtype=np.int64),
        "Cr": np.zeros((8 * rows, 8 * columns), dtype=np.int64),
    }
    abort_position = code_slices(state, desc, qtables, jobs, rebuilt, result, parity_fail)
    result.reconstruction = {name: plane.astype(np.uint8) for name, plane in rebuilt.items()}

    record_events = Counter()
    for entry in log:
        record_events.update(entry.events)
    if cut_short:
        record_events["CUT_SHORT"] += 1
    if abort_position is None:
        for name in ("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC"):
            result.events[name] = record_events[name]
        result.events["FRAME_DONE"] = 1
        state.reference = result.reconstruction
    else:
        state.abort_events(result, log, abort_position, cut_short, records_end, len(jobs))
        state.intra_request = True
        state.reference = None

    if desc.adapt:
        state.build(result)
    return result


def code_slices(state, desc, qtables, jobs, rebuilt, result, parity_fail):
    """Decide, pack and reconstruct every MB; returns the abort position or None."""
    columns, rows = result.columns, result.rows
    spare = desc.budget - SLICE_RESERVE
    bound = result.fb_current

    for slice_index, first_row in enumerate(range(0, rows, desc.rows_per_slice)):
        slice_rows = min(desc.rows_per_slice, rows - first_row)
        slice_mbs = slice_rows * columns
        packer = LinkPacker()
        used = 0
        for j in range(slice_mbs):
            position = first_row * columns + j
            mb_y, mb_x = divmod(position, columns)
            if mb_x == 0:
                predictor = (0, 0)
            job = jobs[position]
            if job.blocks is None:
                symbols = mb_symbols(MB_FALLBACK, fill=True)
                chosen = Candidate(MB_FALLBACK, symbols, symbol_bits(symbols, state.current),
                                   {"Y": np.full((16, 16), 128), "Cb": np.full((8, 8), 128),
                                    "Cr": np.full((8, 8), 128)}, 0)
                decision = MbDecision(mb_x, mb_y, MB_FALLBACK, chosen.bits, fill=True)
            else:
                found = candidates(job, state, desc, qtables, rebuilt, mb_x, mb_y, mb_y > first_row,
                                   result.intra_frame, predictor)
                chosen, allowed, forced, event = decide(found, spare, used, slice_mbs - j, bound)
                mv = job.blocks[3]
                intra = next(candidate for candidate in found if candidate.mb_type == MB_INTRA)
                decision = MbDecision(
                    mb_x, mb_y, chosen.mb_type, chosen.bits, chosen.distortion,
                    costs={candidate.mb_type: candidate.cost for candidate in found},
                    candidate_bits={candidate.mb_type: candidate.bits for candidate in found},
                    allowed=allowed, modes=intra.modes, mv=mv,
                    mvd=(mv[0] - predictor[0], mv[1] - predictor[1]), forced=forced, fallback_event=event)
                if event:
                    result.events["FALLBACK"] += 1
                    result.fallback_mcus.append((mb_x, mb_y))
            used += chosen.bits
            result.decisions.append(decision)
            result.mcu_kinds.append(decision.type_name)
            result.mcu_bits.append(chosen.bits)

            if not pack(state, packer, chosen.symbols, parity_fail):
                result.packets.append((tuser(PKT_LINK_SLICE, result.frame_num, slice_index),
                                       packer.close(result.frame_num, slice_index, state.set_id)))
                result.aborted = True
                result.abort_position = position
                result.events["PARITY"] = 1
                state.parity_pending = True
                return position

            quantized = chosen.quantized if chosen.quantized is not None else [np.zeros((8, 8), np.int64)] * 6
            result.quantized.append([np.asarray(block).reshape(64) for block in quantized])
            for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
                area = (slice(size * mb_y, size * mb_y + size), slice(size * mb_x, size * mb_x + size))
                rebuilt[name][area] = chosen.reconstruction[name]
            predictor = job.blocks[3] if chosen.mb_type == MB_INTER else (0, 0)

        result.slice_bits.append(used)
        result.packets.append((tuser(PKT_LINK_SLICE, result.frame_num, slice_index),
                               packer.close(result.frame_num, slice_index, state.set_id)))
    return None


def reference_writes(result, desc):
    """Bursts of an accepted link frame as (address, beats), in issue order.

    Luma tile then chroma tile of every MB in coding order, at the addresses
    of the specification, section "Reference frame in memory"; beats are
    128-bit integers with the first sample in bits 7:0.
    """
    desc = LinkDesc.from_dict(desc)
    base = desc.ref_base[result.ref_buf] << 8
    mask = (1 << 40) - 1
    bursts = []
    for mb_y in range(result.rows):
        for mb_x in range(result.columns):
            luma, cb, cr = mb_parts(result.reconstruction, mb_x, mb_y)
            bursts.append(((base + mb_y * desc.ref_stride + 256 * mb_x) & mask, records.pack_samples(luma)))
            chroma_address = base + desc.ref_chroma + mb_y * desc.ref_stride // 2 + 128 * mb_x
            bursts.append((chroma_address & mask, records.pack_samples(cb) + records.pack_samples(cr)))
    return bursts
