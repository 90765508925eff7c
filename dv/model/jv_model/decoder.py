"""Strict baseline JPEG decoder that returns quantized coefficients.

It reads the stream marker by marker, rebuilds each Huffman table's first
codes and base memory by the recurrence of T.81 Annex C, and decodes bit by
bit. Anything that the baseline process or the block's own streams do not
allow raises JpegError: other markers, fill bytes, bad lengths or tables,
restart markers out of sequence or misplaced, padding that is not all ones,
and data after EOI.
"""

from dataclasses import dataclass, field

import numpy as np

from .dct import ZIGZAG
from .huffman import MAX_CODE_LENGTH, first_codes, base_memory

COMPONENT_NAMES = ("Y", "Cb", "Cr")

SOI = 0xD8
EOI = 0xD9
SOF0 = 0xC0
DHT = 0xC4
DQT = 0xDB
DRI = 0xDD
SOS = 0xDA
RST0 = 0xD0


class JpegError(ValueError):
    """The stream is not a valid baseline JPEG of the kind the block writes."""


@dataclass
class DecodeTable:
    """A Huffman table as the decoder keeps it: N(k), C(k), base(k) and HUFFVAL."""

    table_class: int
    table_id: int
    bits: tuple
    huffval: tuple
    first: list = field(default_factory=list)
    base: list = field(default_factory=list)

    @classmethod
    def build(cls, table_class, table_id, bits, huffval):
        table = cls(table_class, table_id, tuple(bits), tuple(huffval))
        table.first = first_codes(bits)
        table.base = base_memory(bits)
        for k in range(MAX_CODE_LENGTH):
            if bits[k] and table.first[k] + bits[k] > (1 << (k + 1)) - 1:
                raise JpegError(f"DHT class {table_class} id {table_id}: length {k + 1} overflows "
                                "or assigns the all-ones code")
        if len(set(huffval)) != len(huffval):
            raise JpegError(f"DHT class {table_class} id {table_id}: HUFFVAL repeats a symbol")
        for value in huffval:
            if table_class == 0 and value > 11:
                raise JpegError(f"DHT DC table {table_id}: category {value} above 11")
            if table_class == 1 and value not in (0x00, 0xF0) and not 1 <= (value & 0xF) <= 10:
                raise JpegError(f"DHT AC table {table_id}: symbol {value:#04x} is not a baseline run/size")
        return table

    def decode(self, reader):
        code = 0
        for k in range(MAX_CODE_LENGTH):
            code = (code << 1) | reader.bit()
            if self.first[k] <= code < self.first[k] + self.bits[k]:
                return self.huffval[code + self.base[k]]
        raise JpegError(f"no code of table class {self.table_class} id {self.table_id} matches "
                        f"at bit {reader.position}")


@dataclass
class Component:
    component_id: int
    h: int
    v: int
    tq: int
    dc_table: int = 0
    ac_table: int = 0


@dataclass
class Headers:
    segments: list = field(default_factory=list)
    qtables: dict = field(default_factory=dict)
    huffman: dict = field(default_factory=dict)
    width: int = 0
    height: int = 0
    components: list = field(default_factory=list)
    restart_interval: int = 0
    restart_markers: list = field(default_factory=list)
    header_length: int = 0


@dataclass
class DecodedJpeg:
    coefficients: dict
    headers: Headers


class BitReader:
    """Bits of one unstuffed entropy-coded segment, most significant first."""

    def __init__(self, data):
        self.bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8)).tolist()
        self.position = 0

    def bit(self):
        if self.position >= len(self.bits):
            raise JpegError("entropy-coded segment ends inside an MCU")
        value = self.bits[self.position]
        self.position += 1
        return value

    def receive(self, count):
        value = 0
        for _ in range(count):
            value = (value << 1) | self.bit()
        return value

    def check_padding(self):
        rest = self.bits[self.position:]
        if len(rest) >= 8:
            raise JpegError(f"{len(rest)} bits left at the end of a restart interval")
        if not all(rest):
            raise JpegError("padding bits are not all ones")


def extend(value, size):
    if size == 0:
        return 0
    return value if value >= (1 << (size - 1)) else value - (1 << size) + 1


class Parser:
    def __init__(self, data):
        self.data = bytes(data)
        self.offset = 0
        self.headers = Headers()
        self.tables = {}

    def byte(self):
        if self.offset >= len(self.data):
            raise JpegError("stream ends early")
        value = self.data[self.offset]
        self.offset += 1
        return value

    def word(self):
        return (self.byte() << 8) | self.byte()

    def marker(self):
        if self.byte() != 0xFF:
            raise JpegError(f"marker expected at offset {self.offset - 1}")
        code = self.byte()
        if code in (0xFF, 0x00):
            raise JpegError(f"fill byte or stuffed zero where a marker is expected at offset {self.offset - 1}")
        return code

    def segment_body(self):
        length = self.word()
        if length < 2 or self.offset + length - 2 > len(self.data):
            raise JpegError(f"segment length {length} at offset {self.offset - 2} is invalid")
        body = self.data[self.offset:self.offset + length - 2]
        self.offset += length - 2
        return body

    def parse_dqt(self, body):
        position = 0
        while position < len(body):
            precision, table_id = body[position] >> 4, body[position] & 0xF
            if precision != 0 or table_id > 3:
                raise JpegError(f"DQT table byte {body[position]:#04x} is not baseline")
            entries = body[position + 1:position + 65]
            if len(entries) != 64:
                raise JpegError("DQT table is cut short")
            if 0 in entries:
                raise JpegError("DQT entry of 0")
            natural = [0] * 64
            for zigzag_index, entry in enumerate(entries):
                natural[ZIGZAG[zigzag_index]] = entry
            self.headers.qtables[table_id] = natural
            position += 65

    def parse_dht(self, body):
        position = 0
        while position < len(body):
            table_class, table_id = body[position] >> 4, body[position] & 0xF
            if table_class > 1 or table_id > 1:
                raise JpegError(f"DHT table byte {body[position]:#04x} is not baseline")
            bits = tuple(body[position + 1:position + 17])
            if len(bits) != 16:
                raise JpegError("DHT BITS cut short")
            count = sum(bits)
            huffval = tuple(body[position + 17:position + 17 + count])
            if len(huffval) != count or count > 256:
                raise JpegError("DHT HUFFVAL cut short or too long")
            table = DecodeTable.build(table_class, table_id, bits, huffval)
            self.tables[(table_class, table_id)] = table
            self.headers.huffman[(table_class, table_id)] = (bits, huffval)
            position += 17 + count

    def parse_sof0(self, body):
        if self.headers.components:
            raise JpegError("second SOF0")
        if len(body) < 6 or body[0] != 8:
            raise JpegError("SOF0 precision is not 8")
        self.headers.height = (body[1] << 8) | body[2]
        self.headers.width = (body[3] << 8) | body[4]
        count = body[5]
        if self.headers.height == 0 or self.headers.width == 0:
            raise JpegError("SOF0 size of 0")
        if count not in (1, 3) or len(body) != 6 + 3 * count:
            raise JpegError(f"SOF0 with {count} components or a bad length")
        for index in range(count):
            component_id, sampling, tq = body[6 + 3 * index:9 + 3 * index]
            h, v = sampling >> 4, sampling & 0xF
            if not (1 <= h <= 4 and 1 <= v <= 4) or tq > 3:
                raise JpegError(f"SOF0 component {component_id} sampling {sampling:#04x} or table {tq}")
            if tq not in self.headers.qtables:
                raise JpegError(f"SOF0 names quantization table {tq} before it is defined")
            self.headers.components.append(Component(component_id, h, v, tq))
        if len({component.component_id for component in self.headers.components}) != count:
            raise JpegError("SOF0 repeats a component id")

    def parse_dri(self, body):
        if len(body) != 2:
            raise JpegError("DRI length is not 4")
        self.headers.restart_interval = (body[0] << 8) | body[1]

    def parse_sos(self, body):
        if not self.headers.components:
            raise JpegError("SOS before SOF0")
        count = body[0] if body else 0
        if count != len(self.headers.components) or len(body) != 4 + 2 * count:
            raise JpegError("the scan must hold every component of the frame")
        for index in range(count):
            component_id, tables = body[1 + 2 * index:3 + 2 * index]
            component = self.headers.components[index]
            if component.component_id != component_id:
                raise JpegError("scan components are not in frame order")
            component.dc_table, component.ac_table = tables >> 4, tables & 0xF
            for key in ((0, component.dc_table), (1, component.ac_table)):
                if key not in self.tables:
                    raise JpegError(f"scan names Huffman table class {key[0]} id {key[1]} that is not defined")
        if tuple(body[-3:]) != (0, 63, 0):
            raise JpegError("scan is not a baseline sequential scan (Ss, Se, Ah/Al)")

    def entropy_segments(self):
        """Unstuffed data between SOS and EOI, split at restart markers."""
        segments = []
        current = bytearray()
        while True:
            if self.offset >= len(self.data):
                raise JpegError("stream ends inside the entropy-coded data")
            value = self.data[self.offset]
            self.offset += 1
            if value != 0xFF:
                current.append(value)
                continue
            if self.offset >= len(self.data):
                raise JpegError("stream ends after a 0xFF byte")
            following = self.data[self.offset]
            self.offset += 1
            if following == 0x00:
                current.append(0xFF)
            elif RST0 <= following <= RST0 + 7:
                segments.append(bytes(current))
                self.headers.restart_markers.append(following - RST0)
                current = bytearray()
            elif following == EOI:
                segments.append(bytes(current))
                return segments
            else:
                raise JpegError(f"marker 0xFF{following:02X} inside entropy-coded data at offset {self.offset - 2}")

    def parse(self):
        if self.marker() != SOI:
            raise JpegError("stream does not start with SOI")
        self.headers.segments.append("SOI")
        handlers = {DQT: ("DQT", self.parse_dqt), DHT: ("DHT", self.parse_dht),
                    SOF0: ("SOF0", self.parse_sof0), DRI: ("DRI", self.parse_dri)}
        while True:
            code = self.marker()
            if code == SOS:
                self.headers.segments.append("SOS")
                self.parse_sos(self.segment_body())
                break
            if code not in handlers:
                raise JpegError(f"marker 0xFF{code:02X} is not allowed before the scan")
            name, handler = handlers[code]
            self.headers.segments.append(name)
            handler(self.segment_body())
        self.headers.header_length = self.offset
        segments = self.entropy_segments()
        self.headers.segments.append("EOI")
        if self.offset != len(self.data):
            raise JpegError(f"{len(self.data) - self.offset} bytes after EOI")
        return segments


def decode_scan(parser, segments):
    headers = parser.headers
    components = headers.components
    h_max = max(component.h for component in components)
    v_max = max(component.v for component in components)
    if len(components) == 1:
        component = components[0]
        columns = -(-(-(-headers.width * component.h // h_max)) // 8)
        rows = -(-(-(-headers.height * component.v // v_max)) // 8)
        mcu_blocks = [(0, 0, 0)]
        block_counts = [(rows, columns)]
        unit_h = unit_v = [1]
    else:
        columns = -(-headers.width // (8 * h_max))
        rows = -(-headers.height // (8 * v_max))
        mcu_blocks = [(index, y, x) for index, component in enumerate(components)
                      for y in range(component.v) for x in range(component.h)]
        if len(mcu_blocks) > 10:
            raise JpegError("more than 10 blocks in an MCU")
        block_counts = [(rows * component.v, columns * component.h) for component in components]
        unit_h = [component.h for component in components]
        unit_v = [component.v for component in components]

    coefficients = [np.zeros((count[0], count[1], 64), dtype=np.int64) for count in block_counts]
    total = rows * columns
    interval = headers.restart_interval or total
    expected_intervals = -(-total // interval)
    if len(segments) != expected_intervals:
        raise JpegError(f"{len(segments)} restart intervals, {expected_intervals} expected")
    for index, marker in enumerate(headers.restart_markers):
        if marker != index % 8:
            raise JpegError(f"restart marker RST{marker} where RST{index % 8} is expected")

    dc_tables = [parser.tables[(0, component.dc_table)] for component in components]
    ac_tables = [parser.tables[(1, component.ac_table)] for component in components]
    for segment_index, segment in enumerate(segments):
        reader = BitReader(segment)
        predictors = [0] * len(components)
        first = segment_index * interval
        for mcu in range(first, min(first + interval, total)):
            mcu_y, mcu_x = divmod(mcu, columns)
            for component_index, y, x in mcu_blocks:
                block = coefficients[component_index][mcu_y * unit_v[component_index] + y,
                                                      mcu_x * unit_h[component_index] + x]
                decode_block(reader, block, dc_tables[component_index], ac_tables[component_index],
                             predictors, component_index)
        reader.check_padding()
    return {COMPONENT_NAMES[index]: array for index, array in enumerate(coefficients)}


def decode_block(reader, block, dc_table, ac_table, predictors, component_index):
    category = dc_table.decode(reader)
    predictors[component_index] += extend(reader.receive(category), category)
    block[0] = predictors[component_index]
    k = 1
    while k < 64:
        symbol = ac_table.decode(reader)
        run, size = symbol >> 4, symbol & 0xF
        if size == 0:
            if run == 0:
                return
            if k + 16 > 63:
                raise JpegError("ZRL runs past the end of the block")
            k += 16
            continue
        k += run
        if k > 63:
            raise JpegError("run runs past the end of the block")
        block[ZIGZAG[k]] = extend(reader.receive(size), size)
        k += 1


def decode_jpeg(data):
    """Parse and decode a whole stream; returns DecodedJpeg(coefficients, headers)."""
    parser = Parser(data)
    segments = parser.parse()
    coefficients = decode_scan(parser, segments)
    return DecodedJpeg(coefficients, parser.headers)


def decode_coefficients(data):
    """Quantized coefficients {component: array[blocks_y][blocks_x][64]} in natural order."""
    return decode_jpeg(data).coefficients
