"""Reference packer for the jv_pack testbench, written from the interface manual and the specification.

It covers the frame-header packet ("Frame-header segments"), the slice packets with 0xFF stuffing,
padding with ones and restart markers ("Bitstream packets"), the data bit count D ("Rate guard")
and the end of a frame after a parity error ("Errors"), and the link mode's frame-header and slice
packets with their CRC-32 ("Link mode", sections "Packets" and "Errors in the link mode"). The bytes
of a link slice come from the encoder model's slice packer.
"""

import heapq
import sys
import zlib
from pathlib import Path

from symbol_ref import (CF_420, CF_422, CF_444, CF_GRAY, SK_ABORT, SK_CODE, SK_RAW, SK_ROW_END, ZIGZAG, Sym,
                        block_symbols)

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from jv_model.link import LinkPacker  # noqa: E402

# tables as in the unit interface manual
TABLE_DC_LUMA = 0
TABLE_AC_LUMA = 1
TABLE_DC_CHROMA = 2
TABLE_AC_CHROMA = 3

PKT_HEADER = 0
PKT_SLICE = 1

DC_ALPHABET = tuple(range(12))
AC_ALPHABET = tuple([0x00, 0xF0] + [(run << 4) | size for run in range(16) for size in range(1, 11)])
ALPHABETS = (DC_ALPHABET, AC_ALPHABET, DC_ALPHABET, AC_ALPHABET)

# MCU width, height and blocks (luma blocks first) per chroma format
MCU_SHAPE = {
    CF_GRAY: (8, 8, ("Y",)),
    CF_420: (16, 16, ("Y", "Y", "Y", "Y", "Cb", "Cr")),
    CF_422: (16, 8, ("Y", "Y", "Cb", "Cr")),
    CF_444: (8, 8, ("Y", "Cb", "Cr")),
}


def tuser(kind, frame, slice_index):
    return kind | (frame << 4) | (slice_index << 20)


def canonical_codes(bits, huffval):
    """Code and length of every symbol, from BITS and HUFFVAL as in T.81 Annex C."""
    codes = {}
    code = 0
    position = 0
    for length in range(1, 17):
        for _ in range(bits[length - 1]):
            codes[huffval[position]] = (code, length)
            position += 1
            code += 1
        code <<= 1
    assert position == len(huffval)
    return codes


def random_table(rng, alphabet, count=None, skew=1.0):
    """A valid BITS/HUFFVAL for a random subset of the alphabet, lengths at most 16, all-ones unused."""
    while True:
        size = count if count is not None else rng.randint(2, len(alphabet))
        symbols = rng.sample(list(alphabet), size)
        weights = [int(rng.paretovariate(skew) * 8) + 1 for _ in symbols] + [0]
        heap = [(weight, index, None) for index, weight in enumerate(weights)]
        heapq.heapify(heap)
        tag = len(weights)
        while len(heap) > 1:
            first = heapq.heappop(heap)
            second = heapq.heappop(heap)
            heapq.heappush(heap, (first[0] + second[0], tag, (first, second)))
            tag += 1
        lengths = {}
        stack = [(heap[0], 0)]
        while stack:
            (weight, index, children), depth = stack.pop()
            if children is None:
                lengths[index] = max(depth, 1)
            else:
                stack.append((children[0], depth + 1))
                stack.append((children[1], depth + 1))
        if max(lengths.values()) > 16:
            continue
        pseudo = len(symbols)
        # the pseudo-symbol takes the last code of the longest length
        order = sorted(range(len(symbols)), key=lambda i: (lengths[i], symbols[i]))
        if lengths[pseudo] != max(lengths.values()):
            continue
        bits = [0] * 16
        for i in order:
            bits[lengths[i] - 1] += 1
        huffval = [symbols[i] for i in order]
        codes = canonical_codes(bits, huffval)
        longest = max(length for _, length in codes.values())
        if any(code == (1 << length) - 1 for code, length in codes.values()):
            continue
        assert longest <= 16
        return bits, huffval


class TableSet:
    """Four JPEG tables as BITS/HUFFVAL with their canonical codes."""

    def __init__(self, tables):
        self.tables = [(list(bits), list(huffval)) for bits, huffval in tables]
        self.codes = [canonical_codes(bits, huffval) for bits, huffval in self.tables]

    def count(self, table):
        return len(self.tables[table][1])

    def dht_byte(self, table, index):
        bits, huffval = self.tables[table]
        data = bits + huffval
        return data[index] if index < len(data) else None

    def symbols(self, table):
        return self.tables[table][1]


def mcu_columns(chroma, width):
    mcu_w = MCU_SHAPE[chroma][0]
    return (width + mcu_w - 1) // mcu_w


def mcu_rows(chroma, height):
    mcu_h = MCU_SHAPE[chroma][1]
    return (height + mcu_h - 1) // mcu_h


def header_bytes(chroma, width, height, qt_tables, table_set):
    """The frame-header packet, qt_tables in natural order."""
    gray = chroma == CF_GRAY
    out = bytearray(b"\xFF\xD8")

    tables = [0] if gray else [0, 1]
    dqt = bytearray()
    for t in tables:
        dqt.append(t)
        dqt.extend(qt_tables[t][ZIGZAG[i]] for i in range(64))
    out += b"\xFF\xDB" + (len(dqt) + 2).to_bytes(2, "big") + dqt

    dht = bytearray()
    order = [(TABLE_DC_LUMA, 0x00), (TABLE_AC_LUMA, 0x10)]
    if not gray:
        order += [(TABLE_DC_CHROMA, 0x01), (TABLE_AC_CHROMA, 0x11)]
    for table, class_id in order:
        bits, huffval = table_set.tables[table]
        dht.append(class_id)
        dht.extend(bits)
        dht.extend(huffval)
    out += b"\xFF\xC4" + (len(dht) + 2).to_bytes(2, "big") + dht

    sampling = {CF_GRAY: 0x11, CF_420: 0x22, CF_422: 0x21, CF_444: 0x11}[chroma]
    components = [(1, sampling, 0)] if gray else [(1, sampling, 0), (2, 0x11, 1), (3, 0x11, 1)]
    sof = bytearray([8]) + height.to_bytes(2, "big") + width.to_bytes(2, "big")
    sof.append(len(components))
    for ident, factors, qt in components:
        sof += bytes([ident, factors, qt])
    out += b"\xFF\xC0" + (len(sof) + 2).to_bytes(2, "big") + sof

    out += b"\xFF\xDD\x00\x04" + mcu_columns(chroma, width).to_bytes(2, "big")

    sos = bytearray([len(components)])
    for ident, _, _ in components:
        sos += bytes([ident, 0x00 if ident == 1 else 0x11])
    sos += b"\x00\x3F\x00"
    out += b"\xFF\xDA" + (len(sos) + 2).to_bytes(2, "big") + sos
    return bytes(out)


class FrameResult:
    def __init__(self):
        self.packets = []
        self.data_bits = []
        self.aborted = False
        # link slices ended by a parity error as (slice, first row, last row), and their look-ups
        self.lost = []
        self.lookups = 0


def pack_frame(symbols, table_set, frame, abort_at=None):
    """Slice packets of one frame.

    abort_at is the position in symbols of the SK_CODE symbol whose look-up fails parity.
    """
    result = FrameResult()
    packet = bytearray()
    bits = []
    data_bits = 0
    row = 0
    slice_index = 0

    def emit_bytes(count_stuffing):
        nonlocal data_bits
        while len(bits) >= 8:
            value = int("".join(str(b) for b in bits[:8]), 2)
            del bits[:8]
            packet.append(value)
            if value == 0xFF:
                packet.append(0x00)
                if count_stuffing:
                    data_bits += 8

    def end_row(marker):
        if bits:
            bits.extend([1] * (8 - len(bits)))
            emit_bytes(False)
        packet.extend([0xFF, marker])

    def close_packet():
        nonlocal packet, slice_index, data_bits
        result.packets.append((tuser(PKT_SLICE, frame, slice_index), bytes(packet)))
        packet = bytearray()
        slice_index += 1
        data_bits = 0

    for position, sym in enumerate(symbols):
        if sym.kind == SK_ABORT:
            raise ValueError("SK_ABORT in a stream without a parity error")
        if sym.kind == SK_ROW_END:
            end_row(0xD9 if sym.frame_last else 0xD0 + (row % 8))
            row += 1
            if sym.slice_last or sym.frame_last:
                close_packet()
            if sym.frame_last:
                break
            continue
        if position == abort_at:
            assert sym.kind == SK_CODE
            end_row(0xD9)
            close_packet()
            result.aborted = True
            break
        value, length = 0, 0
        if sym.kind == SK_CODE:
            value, length = table_set.codes[sym.table][sym.symbol]
        value = (value << sym.extra_len) | (sym.extra & ((1 << sym.extra_len) - 1))
        length += sym.extra_len
        if length:
            bits.extend(int(c) for c in format(value, f"0{length}b"))
        data_bits += length
        emit_bytes(True)
        if sym.mcu_last:
            result.data_bits.append(data_bits)
    return result


def beats(data):
    """(tdata, tkeep, last) per 64-bit beat, the first byte in bits 7:0."""
    out = []
    for start in range(0, len(data), 8):
        chunk = data[start:start + 8]
        word = int.from_bytes(bytes(chunk) + bytes(8 - len(chunk)), "little")
        out.append((word, (1 << len(chunk)) - 1, start + 8 >= len(data)))
    return out


# JPEG-valid symbols from quantized coefficients

def random_block(rng, density, ac_range=1023):
    block = [0] * 64
    dc_range = 1023 if rng.random() < 0.1 else 200
    block[0] = rng.randint(-dc_range, dc_range)
    for k in range(1, 64):
        if rng.random() < density:
            magnitude = int(min(ac_range, rng.expovariate(1 / 12) + 1))
            block[k] = magnitude if rng.random() < 0.5 else -magnitude
    return block


def jpeg_frame(rng, chroma, width, height, rows_per_slice, density=0.2):
    """Symbols of a frame of random quantized blocks and the blocks per component.

    Returns (symbols, blocks) where blocks maps component to a dict (block_row, block_col) -> block.
    """
    mcu_w, mcu_h, layout = MCU_SHAPE[chroma]
    columns = mcu_columns(chroma, width)
    rows = mcu_rows(chroma, height)
    luma_w = mcu_w // 8
    symbols = []
    blocks = {"Y": {}, "Cb": {}, "Cr": {}}
    for row in range(rows):
        predictors = {"Y": 0, "Cb": 0, "Cr": 0}
        for column in range(columns):
            luma_index = 0
            for position, component in enumerate(layout):
                block = random_block(rng, density)
                dc_table, ac_table = (0, 1) if component == "Y" else (2, 3)
                syms = block_symbols(block, block[0] - predictors[component], dc_table, ac_table)
                predictors[component] = block[0]
                if component == "Y":
                    block_row = row * (mcu_h // 8) + luma_index // luma_w
                    block_col = column * luma_w + luma_index % luma_w
                    luma_index += 1
                else:
                    block_row, block_col = row, column
                blocks[component][(block_row, block_col)] = block
                if position == len(layout) - 1:
                    syms[-1].mcu_last = True
                symbols.extend(syms)
        last_row = row == rows - 1
        slice_last = (row + 1) % rows_per_slice == 0 or last_row
        symbols.append(Sym(SK_ROW_END, slice_last=slice_last, frame_last=last_row))
    return symbols, blocks


# link mode packets ("Link mode", sections "Macroblock syntax" and "Packets")

TABLE_SIDE = 4
PKT_LINK_HEADER = 2
PKT_LINK_SLICE = 3
SIDE_ALPHABET = tuple(range(64))
LINK_ALPHABETS = ALPHABETS + (SIDE_ALPHABET,)

# every code length of a set, in the order of the frame-header packet
LENGTH_ORDER = tuple((table, symbol) for table in range(5) for symbol in sorted(LINK_ALPHABETS[table]))


class LinkTableSet(TableSet):
    """Four JPEG tables and the side table, each covering its whole alphabet."""

    def __init__(self, tables, side):
        super().__init__(tables)
        self.tables.append((list(side[0]), list(side[1])))
        self.codes.append(canonical_codes(*side))
        for table, alphabet in enumerate(LINK_ALPHABETS):
            assert set(self.codes[table]) == set(alphabet), f"table {table} does not cover its alphabet"

    def lengths(self):
        return [self.codes[table][symbol][1] for table, symbol in LENGTH_ORDER]


def default_side_table():
    """The built-in side table codes symbol s as the 7-bit value s."""
    bits = [0] * 16
    bits[6] = 64
    return bits, list(range(64))


def with_crc(data):
    return bytes(data) + zlib.crc32(bytes(data)).to_bytes(4, "big")


def link_header_bytes(frame, width, height, rows, qt_tables, set_id, lengths, left_open):
    """The link frame-header packet, qt_tables in natural order, lengths None when not carried.

    left_open holds one flag per MB column for the left map, set when the column has its left samples.
    """
    out = bytearray(b"\x4A\x56\x00")
    for value in (frame, width, height, rows):
        out += value.to_bytes(2, "big")
    for table in (0, 1):
        out.extend(qt_tables[table][ZIGZAG[i]] for i in range(64))
    out.append(set_id)
    out.append(0 if lengths is None else 1)
    if lengths is not None:
        out.extend(lengths)
    left_map = bytearray((len(left_open) + 7) // 8)
    for column, available in enumerate(left_open):
        if available:
            left_map[column // 8] |= 0x80 >> (column % 8)
    out.extend(left_map)
    return with_crc(out)


def pack_link_frame(symbols, table_set, default_set, frame, set_id):
    """Slice packets of one link frame: MB bits MSB first without stuffing, ones padding, length, CRC.

    A slice uses the default set and identifier 0 when its first symbol carries the flag. A look-up
    marked perr fails parity, which drops that symbol and the rest of the slice's bits, closes the
    slice as usual and reports the slice's rows. A dropped MB is an item of no bits, so a slice of
    dropped MBs alone leaves with length 0.
    """
    result = FrameResult()
    slice_index = 0
    packer = LinkPacker()
    data_bits = 0
    first = None
    dead = False

    for sym in symbols:
        if sym.kind == SK_ABORT:
            raise ValueError("SK_ABORT in a link stream without a header parity error")
        if first is None:
            first = sym
        codes = default_set.codes if first.dflt else table_set.codes
        if sym.kind == SK_ROW_END:
            assert sym.slice_last or sym.frame_last, "a link row end closes a slice"
            packet = packer.close(frame, slice_index, 0 if first.dflt else set_id)
            result.packets.append((tuser(PKT_LINK_SLICE, frame, slice_index), packet))
            if dead:
                result.lost.append((slice_index, first.row, sym.row))
            slice_index += 1
            packer = LinkPacker()
            data_bits = 0
            first = None
            dead = False
            if sym.frame_last:
                break
            continue
        if sym.kind == SK_CODE and not dead:
            result.lookups += 1
            if sym.perr and not first.dflt:
                dead = True
        if not dead:
            value, length = 0, 0
            if sym.kind == SK_CODE:
                value, length = codes[sym.table][sym.symbol]
            value = (value << sym.extra_len) | (sym.extra & ((1 << sym.extra_len) - 1))
            length += sym.extra_len
            packer.put(value, length)
            data_bits += length
        if sym.mcu_last:
            result.data_bits.append(data_bits)
    return result
