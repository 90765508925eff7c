"""Strict decoder of link-mode packets, apart from the encoder, that keeps its own reference."""

import zlib
from dataclasses import dataclass, field

import numpy as np

from .dct import K, ZIGZAG
from .huffman import DEFAULT_SET, MAX_CODE_LENGTH, base_memory, first_codes

KIND_HEADER_TUSER = 2
KIND_SLICE_TUSER = 3
HEADER_FIXED = 141
LENGTH_BYTES = 412
TRAILER = 8

DC_SYMBOLS = list(range(12))
AC_SYMBOLS = sorted([0x00, 0xF0] + [(run << 4) | size for run in range(16) for size in range(1, 11)])
SIDE_SYMBOLS = list(range(64))
HEADER_ORDER = (DC_SYMBOLS, AC_SYMBOLS, DC_SYMBOLS, AC_SYMBOLS, SIDE_SYMBOLS)


class LinkError(ValueError):
    """A packet or a sequence of packets that the link mode does not allow."""


@dataclass
class CodeTable:
    """Decoding form of one table: N(k), C(k), base(k) and the symbols in canonical order."""

    counts: list
    first: list
    base: list
    symbols: list

    @classmethod
    def from_lengths(cls, lengths):
        """lengths maps every symbol of the alphabet to its code length, 1 to 16."""
        counts = [0] * MAX_CODE_LENGTH
        for symbol, length in lengths.items():
            if not 1 <= length <= MAX_CODE_LENGTH:
                raise LinkError(f"code length {length} of symbol {symbol:#x} outside 1 to 16")
            counts[length - 1] += 1
        symbols = sorted(lengths, key=lambda symbol: (lengths[symbol], symbol))
        first = first_codes(counts)
        for k in range(MAX_CODE_LENGTH):
            if counts[k] and first[k] + counts[k] > (1 << (k + 1)) - 1:
                raise LinkError(f"codes of length {k + 1} overflow or take the all-ones word")
        return cls(counts, first, base_memory(counts), symbols)

    def decode(self, reader):
        code = 0
        for k in range(MAX_CODE_LENGTH):
            code = (code << 1) | reader.bit()
            if self.first[k] <= code < self.first[k] + self.counts[k]:
                return self.symbols[code + self.base[k]]
        raise LinkError(f"no code matches at bit {reader.position}")


class Reader:
    """MB data bits of one slice, most significant bit first."""

    def __init__(self, data):
        self.bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8)).tolist()
        self.position = 0

    def bit(self):
        if self.position >= len(self.bits):
            raise LinkError("slice data ends inside an MB")
        value = self.bits[self.position]
        self.position += 1
        return value

    def value(self, count):
        """A signed field of count bits by the extra-bit rule."""
        raw = 0
        for _ in range(count):
            raw = (raw << 1) | self.bit()
        if count and raw < (1 << (count - 1)):
            return raw - (1 << count) + 1
        return raw


@dataclass
class FrameHeader:
    frame_num: int
    width: int
    height: int
    rows_per_slice: int
    qtables: list
    set_id: int
    carried: bool
    columns: int = 0
    rows: int = 0
    left_open: list = field(default_factory=list)


@dataclass
class DecodedSlice:
    """What a slice packet held: its set, the MBs decoded whole from its first MB on, and how it ended.

    end is "whole" when every MB of the slice was decoded, "ended" when the
    data stopped cleanly after fewer MBs (an empty slice included), and
    "truncated" when the data stopped inside an MB. A slice concealed whole
    ends "lost" when its packet did not arrive and "unknown set" when it
    named a table set that the decoder does not hold.
    """

    index: int
    set_id: int
    mbs: int
    end: str
    bits: int


@dataclass
class DecodedMb:
    """One decoded MB: type, vector and its difference (inter), luma modes (intra), quantized blocks, bits."""

    mb_type: int
    mv: tuple = (0, 0)
    mvd: tuple = (0, 0)
    modes: tuple = ()
    blocks: list = field(default_factory=list)
    bits: int = 0


def inverse_transform(coefficients):
    """r(y, x) from G(8v + u), both passes with the rounding of the specification."""
    g = np.asarray(coefficients, dtype=np.int64).reshape(8, 8)
    h = (np.einsum("vu,vy->uy", g, K) + (1 << 12)) >> 13
    return (np.einsum("uy,ux->yx", h, K) + (1 << 23)) >> 24


def clamped(plane, top, left, size):
    height, width = plane.shape
    out = np.empty((size, size), dtype=np.int64)
    for j in range(size):
        row = min(max(top + j, 0), height - 1)
        for i in range(size):
            out[j, i] = plane[row, min(max(left + i, 0), width - 1)]
    return out


def unpack_packets(packets):
    """Packets given as bytes or as (TUSER, bytes); TUSER, when given, is checked."""
    datas = []
    for index, packet in enumerate(packets):
        if isinstance(packet, tuple):
            user, data = packet
            kind = KIND_HEADER_TUSER if index == 0 else KIND_SLICE_TUSER
            slice_index = 0 if index == 0 else index - 1
            if user & 0xF != kind or (user >> 20) & 0x1FF != slice_index or user >> 29:
                raise LinkError(f"packet {index}: TUSER {user:#x} does not match its kind and slice")
            datas.append((user, bytes(data)))
        else:
            datas.append((None, bytes(packet)))
    return datas


def left_map_bytes(columns):
    return -(-columns // 8)


def parse_left_map(data, columns):
    """Per MB column, whether the left map gives it the samples of the MB to the left."""
    bits = [bool(data[column // 8] & (0x80 >> (column % 8))) for column in range(8 * len(data))]
    if bits[0]:
        raise LinkError("left map marks column 0")
    if any(bits[columns:]):
        raise LinkError(f"left map marks a column past column {columns - 1}")
    return bits[:columns]


def check_crc(data, label):
    if len(data) < 4:
        raise LinkError(f"{label}: packet of {len(data)} bytes")
    if zlib.crc32(data[:-4]) != int.from_bytes(data[-4:], "big"):
        raise LinkError(f"{label}: CRC mismatch")


def default_tables():
    return [CodeTable.from_lengths({symbol: DEFAULT_SET[table].length[symbol] for symbol in alphabet})
            for table, alphabet in enumerate(HEADER_ORDER)]


class LinkDecoder:
    """Decoder of a link stream, one frame at a time, with its own reference frame.

    decode_frame(packets) takes the frame-header packet and every slice
    packet of one frame, as bytes or (TUSER, bytes), and returns the
    reconstruction planes {Y, Cb, Cr} as uint8 arrays of whole MBs. It keeps
    the code set that the last carried lengths defined and the reference for
    the next frame. slice_bits lists the MB data bits of each slice of the
    last frame, before padding, and mbs its DecodedMb records in raster order.

    With partial set, a slice may hold fewer MBs than its rows, as a slice
    that ended early, was emitted empty or was cut by a parity error does.
    MBs that were not decoded are None in mbs, False in decoded, and are
    concealed with the co-located MB of the reference (128 without one).
    slices holds a DecodedSlice per slice. A slice may use the default set
    (identifier 0) in a frame of another set, and every later slice of the
    frame must then use it too.
    """

    def __init__(self):
        self.reference = None
        self.set_id = None
        self.tables = None
        self.defaults = default_tables()
        self.slice_bits = []
        self.mbs = []
        self.decoded = []
        self.slices = []
        self.header = None

    # headers

    def parse_header(self, data, strict=True):
        """The frame header; without strict, a set that is neither carried nor held is allowed."""
        check_crc(data, "frame header")
        if data[:3] != b"\x4a\x56\x00":
            raise LinkError(f"frame header sync {data[:3].hex()}")
        if len(data) < HEADER_FIXED + 4:
            raise LinkError(f"frame header of {len(data)} bytes")
        carried = data[140]
        if carried not in (0, 1):
            raise LinkError(f"code-length flag {carried}")
        width = int.from_bytes(data[5:7], "big")
        height = int.from_bytes(data[7:9], "big")
        rows_per_slice = int.from_bytes(data[9:11], "big")
        if not 1 <= width <= 4096 or not 1 <= height <= 2176 or rows_per_slice == 0:
            raise LinkError(f"size {width}x{height}, {rows_per_slice} rows per slice")
        columns = -(-width // 16)
        map_at = HEADER_FIXED + (LENGTH_BYTES if carried else 0)
        expected = map_at + left_map_bytes(columns) + 4
        if len(data) != expected:
            raise LinkError(f"frame header of {len(data)} bytes, {expected} expected")
        qtables = []
        for table in range(2):
            entries = data[11 + 64 * table:75 + 64 * table]
            natural = [0] * 64
            for position, entry in enumerate(entries):
                if entry < 2:
                    raise LinkError(f"quantization entry {entry} in table {table}")
                natural[ZIGZAG[position]] = entry
            qtables.append(natural)
        header = FrameHeader(int.from_bytes(data[3:5], "big"), width, height, rows_per_slice, qtables,
                             data[139], bool(carried))
        header.columns = columns
        header.rows = -(-height // 16)
        header.left_open = parse_left_map(data[map_at:map_at + left_map_bytes(columns)], columns)

        if carried:
            lengths = data[HEADER_FIXED:HEADER_FIXED + LENGTH_BYTES]
            tables = []
            offset = 0
            for alphabet in HEADER_ORDER:
                tables.append(CodeTable.from_lengths(dict(zip(alphabet, lengths[offset:offset + len(alphabet)]))))
                offset += len(alphabet)
            if header.set_id == 0:
                default = bytes(DEFAULT_SET[table].length[symbol]
                                for table, alphabet in enumerate(HEADER_ORDER) for symbol in alphabet)
                if lengths != default:
                    raise LinkError("set 0 carries lengths other than the default set's")
            self.tables = tables
            self.set_id = header.set_id
        elif strict and (self.tables is None or header.set_id != self.set_id):
            raise LinkError(f"set {header.set_id} is not carried and the decoder holds set {self.set_id}")
        return header

    def check_slice(self, data, header, index, user):
        label = f"slice {index}"
        check_crc(data, label)
        if len(data) < 8 + TRAILER:
            raise LinkError(f"{label}: packet of {len(data)} bytes")
        if data[:3] != b"\x4a\x56\x01":
            raise LinkError(f"{label}: sync {data[:3].hex()}")
        if int.from_bytes(data[3:5], "big") != header.frame_num:
            raise LinkError(f"{label}: frame number {int.from_bytes(data[3:5], 'big')}")
        if int.from_bytes(data[5:7], "big") != index:
            raise LinkError(f"{label}: slice index {int.from_bytes(data[5:7], 'big')}")
        if data[7] not in (header.set_id, 0):
            raise LinkError(f"{label}: table set {data[7]} in a frame of set {header.set_id}")
        length = int.from_bytes(data[-8:-4], "big")
        if length != len(data) - 8 - TRAILER:
            raise LinkError(f"{label}: length field {length} for {len(data) - 8 - TRAILER} data bytes")
        if user is not None and (user >> 4) & 0xFFFF != header.frame_num:
            raise LinkError(f"{label}: TUSER frame number")
        return data[8:-TRAILER]

    # frames

    def decode_frame(self, packets, partial=False):
        """Decode one frame's packets; returns {Y, Cb, Cr} uint8 planes and keeps them as the reference."""
        datas = unpack_packets(packets)
        if not datas:
            raise LinkError("no packets")
        user, data = datas[0]
        header = self.parse_header(data)
        if user is not None and (user >> 4) & 0xFFFF != header.frame_num:
            raise LinkError("frame header: TUSER frame number")
        slices = -(-header.rows // header.rows_per_slice)
        if len(datas) != 1 + slices:
            raise LinkError(f"{len(datas) - 1} slice packets, {slices} expected")
        return self.decode_body(header, {index: datas[1 + index] for index in range(slices)}, partial)

    def decode_body(self, header, slice_datas, partial=False, conceal_unknown=False):
        """Decode the slices of a frame whose header is parsed; slice_datas maps index to (TUSER, bytes).

        A slice missing from slice_datas is lost and concealed whole with the
        co-located MBs of the reference. With conceal_unknown, a slice whose
        table set the decoder does not hold is treated as lost too. Intra MBs
        take left availability from the header's left map.
        """
        slices = -(-header.rows // header.rows_per_slice)

        planes = {
            "Y": np.zeros((16 * header.rows, 16 * header.columns), dtype=np.int64),
            "Cb": np.zeros((8 * header.rows, 8 * header.columns), dtype=np.int64),
            "Cr": np.zeros((8 * header.rows, 8 * header.columns), dtype=np.int64),
        }
        self.slice_bits = []
        self.mbs = []
        self.decoded = []
        self.slices = []
        on_default = False
        for index in range(slices):
            first_row = index * header.rows_per_slice
            entry = slice_datas.get(index)
            tables = None
            if entry is not None:
                user, data = entry
                reader = Reader(self.check_slice(data, header, index, user))
                set_id = data[7]
                if on_default and set_id != 0:
                    raise LinkError(f"slice {index}: set {set_id} after an earlier slice of the frame used the "
                                    "default")
                on_default = set_id == 0
                if set_id == 0:
                    tables = self.defaults
                elif self.tables is not None and set_id == self.set_id:
                    tables = self.tables
                elif not conceal_unknown:
                    raise LinkError(f"slice {index}: set {set_id} is not held")
            if tables is None:
                for mb_y in range(first_row, min(first_row + header.rows_per_slice, header.rows)):
                    for mb_x in range(header.columns):
                        self.mbs.append(None)
                        self.decoded.append(False)
                        self.conceal(planes, mb_x, mb_y)
                self.slice_bits.append(0)
                self.slices.append(DecodedSlice(index, None if entry is None else set_id, 0,
                                                "lost" if entry is None else "unknown set", 0))
                continue
            end = "whole"
            count = 0
            for mb_y in range(first_row, min(first_row + header.rows_per_slice, header.rows)):
                vector = (0, 0)
                for mb_x in range(header.columns):
                    mb = None
                    if end == "whole":
                        mb, end = self.next_mb(reader, tables, partial)
                    self.mbs.append(mb)
                    self.decoded.append(mb is not None)
                    if mb is None:
                        self.conceal(planes, mb_x, mb_y)
                        continue
                    count += 1
                    if mb.mb_type == 1:
                        mb.mv = (vector[0] + mb.mvd[0], vector[1] + mb.mvd[1])
                    self.rebuild(mb, planes, header, mb_x, mb_y, mb_y > first_row, header.left_open[mb_x])
                    vector = mb.mv if mb.mb_type == 1 else (0, 0)
            self.slice_bits.append(reader.position)
            self.slices.append(DecodedSlice(index, set_id, count, end, reader.position))
            if end == "whole":
                rest = reader.bits[reader.position:]
                if len(rest) >= 8 or not all(rest):
                    raise LinkError(f"slice {index}: {len(rest)} bits after the last MB, or padding not all ones")
        self.header = header
        self.reference = {name: plane.astype(np.uint8) for name, plane in planes.items()}
        return {name: plane.copy() for name, plane in self.reference.items()}

    def next_mb(self, reader, tables, partial):
        """(MB, "whole") for the next MB, or (None, how the slice ended) when the data stops before it."""
        rest = reader.bits[reader.position:]
        if partial and len(rest) < 8 and all(rest):
            return None, "ended"
        start = reader.position
        try:
            mb = self.decode_mb(reader, tables)
        except LinkError:
            if not partial:
                raise
            reader.position = start
            return None, "truncated"
        mb.bits = reader.position - start
        return mb, "whole"

    def conceal(self, planes, mb_x, mb_y):
        """Co-located samples of the reference for an MB that was not received, 128 without a reference."""
        for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
            area = (slice(size * mb_y, size * mb_y + size), slice(size * mb_x, size * mb_x + size))
            if self.reference is not None and self.reference[name].shape == planes[name].shape:
                planes[name][area] = self.reference[name][area]
            else:
                planes[name][area] = 128

    def decode_mb(self, reader, tables=None):
        tables = tables or self.tables
        side = tables[4]
        mb_type = side.decode(reader)
        if mb_type > 3:
            raise LinkError(f"side symbol {mb_type} where an MB type is expected")
        mb = DecodedMb(mb_type)
        if mb_type == 0:
            return mb
        if mb_type == 1:
            difference = []
            for _ in range(2):
                symbol = side.decode(reader)
                if not 8 <= symbol <= 17:
                    raise LinkError(f"side symbol {symbol} where a vector category is expected")
                difference.append(reader.value(symbol - 8))
            mb.mvd = tuple(difference)
        if mb_type == 2:
            modes = []
            for _ in range(4):
                symbol = side.decode(reader)
                if not 4 <= symbol <= 7:
                    raise LinkError(f"side symbol {symbol} where an intra mode is expected")
                modes.append(symbol - 4)
            mb.modes = tuple(modes)
        for index in range(6):
            chroma = index >= 4
            mb.blocks.append(self.decode_block(reader, tables[2 if chroma else 0],
                                               tables[3 if chroma else 1], mb_type == 3))
        return mb

    @staticmethod
    def decode_block(reader, dc_table, ac_table, dc_only):
        """Quantized coefficients of one block in natural order."""
        block = [0] * 64
        category = dc_table.decode(reader)
        if category > 11:
            raise LinkError(f"DC category {category}")
        block[0] = reader.value(category)
        position = 1
        while position < 64:
            symbol = ac_table.decode(reader)
            if symbol == 0x00:
                break
            if dc_only:
                raise LinkError("a fallback block carries an AC coefficient")
            run, size = symbol >> 4, symbol & 0xF
            if symbol == 0xF0:
                position += 16
                if position > 63:
                    raise LinkError("ZRL runs past the end of the block")
                continue
            position += run
            if position > 63 or not 1 <= size <= 10:
                raise LinkError(f"run/size {symbol:#04x} runs past the end of the block")
            block[ZIGZAG[position]] = reader.value(size)
            position += 1
        else:
            if dc_only:
                raise LinkError("a fallback block without EOB")
        return block

    # reconstruction

    def rebuild(self, mb, planes, header, mb_x, mb_y, top_ok, left_ok=None):
        left_ok = mb_x > 0 if left_ok is None else left_ok and mb_x > 0
        if mb.mb_type in (0, 1):
            if self.reference is None or self.reference["Y"].shape != planes["Y"].shape:
                raise LinkError(f"MB ({mb_x}, {mb_y}) is predicted, and the decoder holds no reference "
                                "of the frame's size")
            mv_x, mv_y = mb.mv
            prediction = [
                clamped(self.reference["Y"], 16 * mb_y + mv_y, 16 * mb_x + mv_x, 16),
                clamped(self.reference["Cb"], 8 * mb_y + (mv_y >> 1), 8 * mb_x + (mv_x >> 1), 8),
                clamped(self.reference["Cr"], 8 * mb_y + (mv_y >> 1), 8 * mb_x + (mv_x >> 1), 8),
            ]
            if mb.mb_type == 0:
                self.store(planes, mb_x, mb_y, prediction)
                return
            luma = prediction[0]
            luma_blocks = [luma[0:8, 0:8], luma[0:8, 8:16], luma[8:16, 0:8], luma[8:16, 8:16]]
            rebuilt = [self.add(luma_blocks[i], mb.blocks[i], header.qtables[0]) for i in range(4)]
            rebuilt += [self.add(prediction[1 + i], mb.blocks[4 + i], header.qtables[1]) for i in range(2)]
            self.store(planes, mb_x, mb_y, self.join(rebuilt))
            return
        if mb.mb_type == 3:
            flat = np.full((8, 8), 128, dtype=np.int64)
            rebuilt = [self.add(flat, mb.blocks[i], header.qtables[int(i >= 4)]) for i in range(6)]
            self.store(planes, mb_x, mb_y, self.join(rebuilt))
            return

        # intra, block by block into the frame itself
        luma = planes["Y"]
        for index, mode in enumerate(mb.modes):
            top = 16 * mb_y + 8 * (index >> 1)
            left = 16 * mb_x + 8 * (index & 1)
            above_ok = index >= 2 or top_ok
            beside_ok = index & 1 or left_ok
            above = luma[top - 1, left:left + 8] if above_ok else None
            beside = luma[top:top + 8, left - 1] if beside_ok else None
            if (mode in (1, 3) and beside is None) or (mode in (2, 3) and above is None):
                raise LinkError(f"MB ({mb_x}, {mb_y}) block {index} uses mode {mode} without its samples")
            average = self.dc(above, beside)
            prediction = np.zeros((8, 8), dtype=np.int64)
            for y in range(8):
                for x in range(8):
                    if mode == 0:
                        prediction[y, x] = average
                    elif mode == 1:
                        prediction[y, x] = beside[y]
                    elif mode == 2:
                        prediction[y, x] = above[x]
                    else:
                        corner = luma[top - 1, left - 1]
                        prediction[y, x] = min(max(int(beside[y]) + int(above[x]) - int(corner), 0), 255)
            luma[top:top + 8, left:left + 8] = self.add(prediction, mb.blocks[index], header.qtables[0])
        for index, name in enumerate(("Cb", "Cr")):
            plane = planes[name]
            top, left = 8 * mb_y, 8 * mb_x
            above = plane[top - 1, left:left + 8] if top_ok else None
            beside = plane[top:top + 8, left - 1] if left_ok else None
            prediction = np.full((8, 8), self.dc(above, beside), dtype=np.int64)
            plane[top:top + 8, left:left + 8] = self.add(prediction, mb.blocks[4 + index], header.qtables[1])

    @staticmethod
    def dc(above, beside):
        if above is not None and beside is not None:
            return (int(np.sum(above)) + int(np.sum(beside)) + 8) >> 4
        if above is not None:
            return (int(np.sum(above)) + 4) >> 3
        if beside is not None:
            return (int(np.sum(beside)) + 4) >> 3
        return 128

    @staticmethod
    def add(prediction, block, qtable):
        dequantized = [block[k] * qtable[k] for k in range(64)]
        return np.clip(np.asarray(prediction, dtype=np.int64) + inverse_transform(dequantized), 0, 255)

    @staticmethod
    def join(blocks):
        luma = np.zeros((16, 16), dtype=np.int64)
        luma[0:8, 0:8], luma[0:8, 8:16], luma[8:16, 0:8], luma[8:16, 8:16] = blocks[:4]
        return [luma, blocks[4], blocks[5]]

    @staticmethod
    def store(planes, mb_x, mb_y, parts):
        planes["Y"][16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16] = parts[0]
        planes["Cb"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8] = parts[1]
        planes["Cr"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8] = parts[2]
