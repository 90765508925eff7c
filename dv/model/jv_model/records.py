"""MCU geometry, test pictures and the record format of the interface manual, section "Record format"."""

import copy
from dataclasses import dataclass, field

import numpy as np

from . import dct

CHROMA_GRAY = 0
CHROMA_420 = 1
CHROMA_422 = 2
CHROMA_444 = 3

CHROMA_NAMES = {"gray": CHROMA_GRAY, "420": CHROMA_420, "422": CHROMA_422, "444": CHROMA_444}

# mcu width, mcu height, blocks, sample beats
GEOMETRY = {
    CHROMA_GRAY: (8, 8, 1, 4),
    CHROMA_420: (16, 16, 6, 24),
    CHROMA_422: (16, 8, 4, 16),
    CHROMA_444: (8, 8, 3, 12),
}

HDR_SOF_BIT = 0
HDR_X_LSB = 16
HDR_Y_LSB = 32
HDR_MVX_LSB = 64
HDR_MVY_LSB = 80
MCU_FIELD_MASK = 0x3FF

CONTENT_KINDS = ("random", "smooth", "flat", "checker", "stuffing", "max")


def chroma_code(chroma):
    if isinstance(chroma, str):
        return CHROMA_NAMES[chroma]
    if chroma not in GEOMETRY:
        raise ValueError(f"unknown chroma format {chroma}")
    return int(chroma)


def mcu_geometry(chroma):
    """(mcu_w, mcu_h, blocks, sample_beats) of a chroma format."""
    return GEOMETRY[chroma_code(chroma)]


def mcu_grid(width, height, chroma):
    """(MCU columns, MCU rows) of a picture."""
    mcu_w, mcu_h, _, _ = mcu_geometry(chroma)
    return -(-width // mcu_w), -(-height // mcu_h)


def block_layout(chroma):
    """Blocks of an MCU in coding order as (plane, row offset, column offset) in plane samples."""
    code = chroma_code(chroma)
    if code == CHROMA_GRAY:
        return [("Y", 0, 0)]
    if code == CHROMA_420:
        luma = [("Y", 0, 0), ("Y", 0, 8), ("Y", 8, 0), ("Y", 8, 8)]
    elif code == CHROMA_422:
        luma = [("Y", 0, 0), ("Y", 0, 8)]
    else:
        luma = [("Y", 0, 0)]
    return luma + [("Cb", 0, 0), ("Cr", 0, 0)]


def block_is_chroma(chroma):
    return [plane != "Y" for plane, _, _ in block_layout(chroma)]


def plane_shapes(width, height, chroma):
    """Padded plane shapes (rows, columns) keyed by plane name."""
    code = chroma_code(chroma)
    mcu_w, mcu_h, _, _ = mcu_geometry(code)
    columns, rows = mcu_grid(width, height, code)
    shapes = {"Y": (rows * mcu_h, columns * mcu_w)}
    if code != CHROMA_GRAY:
        shapes["Cb"] = shapes["Cr"] = (rows * 8, columns * 8)
    return shapes


def picture_shapes(width, height, chroma):
    """Unpadded plane shapes: chroma rounded up from the subsampled luma size."""
    code = chroma_code(chroma)
    shapes = {"Y": (height, width)}
    if code == CHROMA_420:
        shapes["Cb"] = shapes["Cr"] = (-(-height // 2), -(-width // 2))
    elif code == CHROMA_422:
        shapes["Cb"] = shapes["Cr"] = (height, -(-width // 2))
    elif code == CHROMA_444:
        shapes["Cb"] = shapes["Cr"] = (height, width)
    return shapes


# picture content

def basis_block(u, v):
    """T.81 cosine basis of column frequency u and row frequency v, values in [-1, 1]."""
    x = np.arange(8)
    column = np.cos((2 * x + 1) * u * np.pi / 16)
    row = np.cos((2 * x + 1) * v * np.pi / 16)
    return np.outer(row, column)


def tile_blocks(shape, make_block):
    rows, columns = shape
    plane = np.zeros((-(-rows // 8) * 8, -(-columns // 8) * 8))
    for by in range(0, plane.shape[0], 8):
        for bx in range(0, plane.shape[1], 8):
            plane[by:by + 8, bx:bx + 8] = make_block()
    return plane[:rows, :columns]


def content_plane(shape, kind, rng, qtable):
    rows, columns = shape
    if kind == "random":
        return rng.integers(0, 256, shape)
    if kind == "flat":
        return np.full(shape, rng.integers(0, 256))
    if kind == "smooth":
        y, x = np.mgrid[0:rows, 0:columns]
        fx, fy = rng.uniform(0.005, 0.05, 2)
        phase = rng.uniform(0, 2 * np.pi, 2)
        values = 128 + 60 * np.sin(fx * x + phase[0]) + 50 * np.cos(fy * y + phase[1])
        values += 0.05 * (x - columns / 2) + rng.normal(0, 1.5, shape)
        return np.clip(np.rint(values), 0, 255)
    if kind == "checker":
        period = int(rng.choice([1, 2, 4, 8]))
        y, x = np.mgrid[0:rows, 0:columns]
        low, high = sorted(rng.integers(0, 256, 2))
        return np.where(((x // period) + (y // period)) % 2 == 0, low, high)
    if kind == "stuffing":
        return stuffing_plane(shape, rng, qtable)
    if kind == "max":
        return max_plane(shape, rng, qtable)
    raise ValueError(f"unknown content kind {kind}")


def stuffing_plane(shape, rng, qtable):
    """Blocks coding runs of 15 zeros before quotients of 2^c - 1.

    The AC terms at zigzag positions 16, 32, 48 and 63 make three run/size
    symbols 15/c and one 14/c, whose codes are long runs of one bits in the
    default and most adapted tables, each followed by c extra one bits.
    Sample rounding may add small terms elsewhere when entries are small.
    """
    positions = [dct.ZIGZAG[index] for index in (16, 32, 48, 63)]
    scale = np.where(np.arange(8) == 0, np.sqrt(0.5), 1.0)
    choices = []
    for size in range(10, 0, -1):
        target = (1 << size) - 1
        samples = np.full((8, 8), 128.0)
        for k in positions:
            v, u = divmod(k, 8)
            samples += 0.25 * scale[u] * scale[v] * target * int(qtable[k]) * basis_block(u, v)
        if samples.min() < 0 or samples.max() > 255:
            continue
        block = np.rint(samples)
        quantized = dct.quantize_blocks(dct.fdct_int_blocks(block), qtable).reshape(64)
        if all(quantized[k] == target for k in positions):
            choices.append(block)
        if len(choices) == 3:
            break
    if not choices:
        choices = [np.clip(np.rint(128 + 60 * basis_block(7, 7)), 0, 255)]
    return tile_blocks(shape, lambda: choices[int(rng.integers(0, len(choices)))])


def max_plane(shape, rng, qtable):
    """Blocks whose 63 AC coefficients all quantize to nonzero values where the table allows it."""
    table = np.asarray(qtable, dtype=np.float64).reshape(8, 8)
    inverse = np.array([[basis_block(u, v) for u in range(8)] for v in range(8)])
    scale = np.where(np.arange(8) == 0, np.sqrt(0.5), 1.0)
    weight = 0.25 * np.outer(scale, scale)

    def make_block():
        best = None
        for _ in range(8):
            signs = rng.choice([-1.0, 1.0], (8, 8))
            levels = signs * table * rng.uniform(1.0, 1.4, (8, 8))
            levels[0, 0] = 0.0
            samples = np.einsum("vu,vuyx->yx", levels * weight, inverse) + 128
            block = np.clip(np.rint(samples), 0, 255)
            quantized = dct.quantize_blocks(dct.fdct_int_blocks(block), qtable)
            zeros = int(np.count_nonzero(quantized.reshape(64)[1:] == 0))
            if best is None or zeros < best[0]:
                best = (zeros, block)
            if zeros == 0:
                break
        return best[1]

    return tile_blocks(shape, make_block)


def make_frame_planes(width, height, chroma, rng, kind="random", qtables=None):
    """Planes of uint8 samples, padded to whole MCUs by edge replication.

    qtables is the (luma, chroma) pair of 64-entry tables the frame will use;
    only the 'stuffing' and 'max' kinds depend on it, and all-ones tables are
    assumed when it is None.
    """
    if kind not in CONTENT_KINDS:
        raise ValueError(f"unknown content kind {kind}")
    if qtables is None:
        qtables = ([1] * 64, [1] * 64)
    padded = plane_shapes(width, height, chroma)
    planes = {}
    for name, shape in picture_shapes(width, height, chroma).items():
        table = qtables[0] if name == "Y" else qtables[1]
        picture = np.asarray(content_plane(shape, kind, rng, table))
        pad_rows = padded[name][0] - shape[0]
        pad_columns = padded[name][1] - shape[1]
        planes[name] = np.pad(picture, ((0, pad_rows), (0, pad_columns)), mode="edge").astype(np.uint8)
    return planes


# records

@dataclass
class Record:
    """One record as presented on the record input.

    beats holds 128-bit integers, the header beat first. tlast_index is the
    beat that carries TLAST, or None when no beat of this record carries it
    (the record then runs on into the beats that follow).
    """

    mcu_x: int
    mcu_y: int
    sof: bool
    beats: list = field(default_factory=list)
    tlast_index: int | None = None

    def stream(self):
        """(tdata, tlast) of each beat."""
        return [(beat, index == self.tlast_index) for index, beat in enumerate(self.beats)]


def header_beat(mcu_x, mcu_y, sof, mv_x=0, mv_y=0):
    return (
        (int(bool(sof)) << HDR_SOF_BIT)
        | ((mcu_x & MCU_FIELD_MASK) << HDR_X_LSB)
        | ((mcu_y & MCU_FIELD_MASK) << HDR_Y_LSB)
        | ((mv_x & 0xFFFF) << HDR_MVX_LSB)
        | ((mv_y & 0xFFFF) << HDR_MVY_LSB)
    )


def parse_header(beat):
    """(sof, mcu_x, mcu_y) of a header beat."""
    return (
        bool((beat >> HDR_SOF_BIT) & 1),
        (beat >> HDR_X_LSB) & MCU_FIELD_MASK,
        (beat >> HDR_Y_LSB) & MCU_FIELD_MASK,
    )


def parse_vector(beat):
    """(mv_x, mv_y) of a link header beat, each a signed 16-bit value."""
    values = []
    for lsb in (HDR_MVX_LSB, HDR_MVY_LSB):
        field = (beat >> lsb) & 0xFFFF
        values.append(field - 0x10000 if field & 0x8000 else field)
    return tuple(values)


def pack_samples(rows):
    """Beats of one plane of an MCU: 16-wide rows one per beat, 8-wide rows two per beat."""
    rows = np.asarray(rows, dtype=np.uint8)
    flat_rows = rows.reshape(-1, 16) if rows.shape[1] == 8 else rows
    if flat_rows.shape[1] != 16:
        raise ValueError("plane width must be 8 or 16")
    return [int.from_bytes(bytes(row), "little") for row in flat_rows]


def unpack_samples(beats, width, height):
    data = b"".join(beat.to_bytes(16, "little") for beat in beats)
    return np.frombuffer(data, dtype=np.uint8).reshape(height, width)


def mcu_planes(planes, chroma, mcu_x, mcu_y):
    """The MCU's part of each plane, keyed by plane name, luma first."""
    code = chroma_code(chroma)
    mcu_w, mcu_h, _, _ = mcu_geometry(code)
    parts = {"Y": planes["Y"][mcu_y * mcu_h:(mcu_y + 1) * mcu_h, mcu_x * mcu_w:(mcu_x + 1) * mcu_w]}
    if code != CHROMA_GRAY:
        for name in ("Cb", "Cr"):
            parts[name] = planes[name][mcu_y * 8:(mcu_y + 1) * 8, mcu_x * 8:(mcu_x + 1) * 8]
    return parts


def sample_beats(planes, chroma, mcu_x, mcu_y):
    beats = []
    for part in mcu_planes(planes, chroma, mcu_x, mcu_y).values():
        beats.extend(pack_samples(part))
    return beats


def beats_to_blocks(beats, chroma):
    """The 8x8 blocks of an MCU in coding order from its sample beats."""
    code = chroma_code(chroma)
    mcu_w, mcu_h, _, _ = mcu_geometry(code)
    luma_beats = mcu_w * mcu_h // 16
    parts = {"Y": unpack_samples(beats[:luma_beats], mcu_w, mcu_h)}
    if code != CHROMA_GRAY:
        parts["Cb"] = unpack_samples(beats[luma_beats:luma_beats + 4], 8, 8)
        parts["Cr"] = unpack_samples(beats[luma_beats + 4:luma_beats + 8], 8, 8)
    return [parts[plane][top:top + 8, left:left + 8] for plane, top, left in block_layout(code)]


def make_record(planes, chroma, mcu_x, mcu_y, sof=False, samples_from=None):
    """A well-formed record at an address; samples_from=(x, y) takes the samples of another MCU."""
    source_x, source_y = samples_from if samples_from is not None else (mcu_x, mcu_y)
    beats = [header_beat(mcu_x, mcu_y, sof)] + sample_beats(planes, chroma, source_x, source_y)
    return Record(mcu_x, mcu_y, bool(sof), beats, len(beats) - 1)


def frame_records(planes, chroma, width, height):
    """Records of a whole frame in raster order, the first with sof set."""
    columns, rows = mcu_grid(width, height, chroma)
    return [
        make_record(planes, chroma, x, y, sof=(x == 0 and y == 0))
        for y in range(rows)
        for x in range(columns)
    ]


def record_at(record, mcu_x, mcu_y, sof=None):
    """Copy of a record with another address, and sof changed when given."""
    result = copy.deepcopy(record)
    result.mcu_x, result.mcu_y = mcu_x, mcu_y
    if sof is not None:
        result.sof = bool(sof)
    result.beats[0] = header_beat(mcu_x, mcu_y, result.sof)
    return result


def short(record, n):
    """Copy with its last n beats removed, TLAST on the new last beat."""
    if not 1 <= n < len(record.beats):
        raise ValueError("a short record keeps its header beat and loses at least one beat")
    result = copy.deepcopy(record)
    result.beats = result.beats[:-n]
    result.tlast_index = len(result.beats) - 1
    return result


def overlong(record, n, fill=0):
    """Copy with n extra beats of the given value, TLAST on the new last beat."""
    if n < 1:
        raise ValueError("an overlong record has at least one extra beat")
    result = copy.deepcopy(record)
    result.beats = result.beats + [fill] * n
    result.tlast_index = len(result.beats) - 1
    return result


def drop_tlast(record):
    """Copy with no TLAST, so it runs on into the following record."""
    result = copy.deepcopy(record)
    result.tlast_index = None
    return result


def beat_stream(records):
    stream = []
    for record in records:
        stream.extend(record.stream())
    return stream


@dataclass
class ParsedRecord:
    """A record as the intake sees it: header fields and the beats up to TLAST."""

    sof: bool
    mcu_x: int
    mcu_y: int
    beats: list


def parse_stream(stream):
    """Split (tdata, tlast) beats into records at TLAST; the beat after TLAST is a header.

    Raises ValueError when the stream ends inside a record, because the intake
    would then wait for more beats.
    """
    parsed = []
    current = []
    for data, last in stream:
        current.append(data)
        if last:
            sof, mcu_x, mcu_y = parse_header(current[0])
            parsed.append(ParsedRecord(sof, mcu_x, mcu_y, current))
            current = []
    if current:
        raise ValueError("the beats end inside a record that has no TLAST")
    return parsed


def split_frames(records):
    """Split records into frames at header beats with sof set, as the intake parses them.

    Returns (leading, frames): records ahead of the first start-of-frame record
    and one list per frame, each as Record objects rebuilt from the parsed beats.
    """
    leading = []
    frames = []
    for parsed in parse_stream(beat_stream(records)):
        record = Record(parsed.mcu_x, parsed.mcu_y, parsed.sof, parsed.beats, len(parsed.beats) - 1)
        if parsed.sof:
            frames.append([record])
        elif frames:
            frames[-1].append(record)
        else:
            leading.append(record)
    return leading, frames
