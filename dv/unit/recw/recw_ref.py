"""Reference placement of reconstructed macroblocks in the reference buffers.

Follows the specification, section "Reference frame in memory", and the record
layout of "Joist-VENC interface", section "Record format".
"""

from dataclasses import dataclass, field

ADDRESS_MASK = (1 << 40) - 1
BEAT_BYTES = 16
LUMA_ROWS = 16
CHROMA_ROWS = 8
LUMA_TILE_BYTES = 256
CHROMA_TILE_BYTES = 128
CR_OFFSET = 64
RECORD_BEATS = 24

# register fields as the shadow holds them
BASE_UNIT = 256
STRIDE_UNIT = 256
CHROMA_UNIT = 128
BASE_BITS = 32
STRIDE_BITS = 24
CHROMA_BITS = 25


@dataclass(frozen=True)
class Layout:
    """REF_BASE0, REF_BASE1 (address bits 39:8) and REF_STRIDE, REF_CHROMA in bytes."""

    base0: int
    base1: int
    stride: int
    chroma: int

    def __post_init__(self):
        assert 0 <= self.base0 < 1 << BASE_BITS and 0 <= self.base1 < 1 << BASE_BITS
        assert self.stride % STRIDE_UNIT == 0 and 0 <= self.stride // STRIDE_UNIT < 1 << STRIDE_BITS
        assert self.chroma % CHROMA_UNIT == 0 and 0 <= self.chroma // CHROMA_UNIT < 1 << CHROMA_BITS

    def fields(self):
        """Shadow fields: bases as written, stride in units of 256 bytes, offset in units of 128."""
        return self.base0, self.base1, self.stride // STRIDE_UNIT, self.chroma // CHROMA_UNIT


@dataclass
class Macroblock:
    buffer: int
    mb_x: int
    mb_y: int
    layout: Layout
    luma: list = field(default_factory=list)
    cb: list = field(default_factory=list)
    cr: list = field(default_factory=list)
    last_in_frame: int = 0


def random_macroblock(rng, buffer, mb_x, mb_y, layout, last_in_frame=0):
    def plane(size):
        return [[rng.randrange(256) for _ in range(size)] for _ in range(size)]

    return Macroblock(buffer, mb_x, mb_y, layout, plane(LUMA_ROWS), plane(CHROMA_ROWS),
                      plane(CHROMA_ROWS), last_in_frame)


def record_beats(mb):
    """The 24 sample beats in record layout, first sample in bits 7:0."""
    beats = [bytes(row) for row in mb.luma]
    for plane in (mb.cb, mb.cr):
        for pair in range(CHROMA_ROWS // 2):
            beats.append(bytes(plane[2 * pair]) + bytes(plane[2 * pair + 1]))
    assert len(beats) == RECORD_BEATS
    return [int.from_bytes(beat, "little") for beat in beats]


def tile_addresses(mb):
    layout = mb.layout
    base = (layout.base1 if mb.buffer else layout.base0) * BASE_UNIT
    luma = base + mb.mb_y * layout.stride + LUMA_TILE_BYTES * mb.mb_x
    chroma = base + layout.chroma + mb.mb_y * layout.stride // 2 + CHROMA_TILE_BYTES * mb.mb_x
    return luma & ADDRESS_MASK, chroma & ADDRESS_MASK


def tile_contents(mb):
    luma = bytearray(LUMA_TILE_BYTES)
    for row, samples in enumerate(mb.luma):
        luma[16 * row:16 * row + 16] = bytes(samples)
    chroma = bytearray(CHROMA_TILE_BYTES)
    for row in range(CHROMA_ROWS):
        chroma[8 * row:8 * row + 8] = bytes(mb.cb[row])
        chroma[CR_OFFSET + 8 * row:CR_OFFSET + 8 * row + 8] = bytes(mb.cr[row])
    return bytes(luma), bytes(chroma)


@dataclass(frozen=True)
class Burst:
    address: int
    beats: tuple

    @property
    def length(self):
        return len(self.beats) - 1


def bursts(mb):
    """The luma and then the chroma burst of one macroblock, beats in address order."""
    result = []
    for address, contents in zip(tile_addresses(mb), tile_contents(mb)):
        beats = tuple(int.from_bytes(contents[i:i + BEAT_BYTES], "little")
                      for i in range(0, len(contents), BEAT_BYTES))
        result.append(Burst(address, beats))
    return result


def place(image, mb):
    """Write a macroblock's tiles into a byte image keyed by address."""
    for address, contents in zip(tile_addresses(mb), tile_contents(mb)):
        for offset, value in enumerate(contents):
            image[(address + offset) & ADDRESS_MASK] = value
