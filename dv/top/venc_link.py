"""Link-mode environment: the frame store on the reference write master, motion estimation and link frames."""

import copy
import random
import zlib
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from numpy.lib.stride_tricks import sliding_window_view
from pyuvm import uvm_component

from venc_agents import cycles_now, value_of
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, VencEnv, VencTest, regs, scaled_table
from jv_model import huffman, link, link_decoder, records

STATUS_REF_BUF = regs.STATUS_REF_BUF
STATUS_INTRA_REQ = regs.STATUS_INTRA_REQ

PKT_LINK_HEADER = 2
PKT_LINK_SLICE = 3

MB_TYPES = ("skip", "inter", "intra", "fallback")
INTRA_MODES = ("DC", "horizontal", "vertical", "gradient")

SLICE_OVERHEAD = 135
CYCLES_PER_MB_TARGET = 450
MAX_OUTSTANDING = 4
STALL_LIMIT = 40_000
LUMA_TILE = 256
CHROMA_TILE = 128
BEAT_BYTES = 16
MEMORY_SIZE = 1 << 40


def mb_grid(width, height):
    return -(-width // 16), -(-height // 16)


def link_fallback_bound(table_set):
    """F of a table set for a link MB (specification, section "Frame-start check")."""
    luma = huffman.block_fallback_bits(table_set[huffman.TABLE_DC_LUMA], table_set[huffman.TABLE_AC_LUMA])
    chroma = huffman.block_fallback_bits(table_set[huffman.TABLE_DC_CHROMA], table_set[huffman.TABLE_AC_CHROMA])
    return table_set[huffman.TABLE_SIDE].length[3] + 4 * luma + 2 * chroma


def link_admission_limit(width, height, rows_per_slice, fb_bound):
    """Smallest BUDGET that the link frame-start check admits."""
    columns, rows = mb_grid(width, height)
    return SLICE_OVERHEAD + min(rows_per_slice, rows) * columns * fb_bound


def pause_pattern(kind, rng):
    """Endless pause pattern for a channel: True holds the channel for one cycle."""
    if kind in (None, "none"):
        while True:
            yield False
    elif kind == "random":
        while True:
            yield rng.random() < 0.4
    elif kind == "bursty":
        while True:
            yield from [False] * rng.randint(1, 30)
            yield from [True] * rng.randint(1, 40)
    elif kind == "stall":
        # short open windows between stalls long enough to fill every buffer behind the port
        while True:
            yield from [False] * rng.randint(50, 600)
            yield from [True] * rng.randint(300, 2500)
    elif kind == "toggle":
        while True:
            yield False
            yield True
    else:
        raise ValueError(f"unknown pause pattern {kind}")


# reference layout

@dataclass(frozen=True)
class RefLayout:
    """REF_BASE0/1 (address bits 39:8), REF_STRIDE and REF_CHROMA in bytes."""

    bases: tuple = (0x0012_3400, 0x0056_7800)
    stride: int = 0x1000
    chroma: int = 0x4_0000

    def base(self, buffer):
        return self.bases[buffer] << 8

    def luma_tile(self, buffer, mb_x, mb_y):
        return self.base(buffer) + mb_y * self.stride + LUMA_TILE * mb_x

    def chroma_tile(self, buffer, mb_x, mb_y):
        return self.base(buffer) + self.chroma + mb_y * self.stride // 2 + CHROMA_TILE * mb_x

    def bursts(self, buffer, columns, rows):
        """(address, AWLEN) of every burst of a frame in the order the block must issue them."""
        order = []
        for mb_y in range(rows):
            for mb_x in range(columns):
                order.append((self.luma_tile(buffer, mb_x, mb_y), LUMA_TILE // BEAT_BYTES - 1))
                order.append((self.chroma_tile(buffer, mb_x, mb_y), CHROMA_TILE // BEAT_BYTES - 1))
        return order

    def fits(self, columns, rows):
        return self.stride % 256 == 0 and self.stride >= LUMA_TILE * columns \
            and self.chroma % 128 == 0 and self.chroma >= rows * self.stride


def layout_for(columns, rows, rng, spare_stride=0):
    """A legal layout with both buffers apart, a stride of spare_stride tiles more than needed."""
    stride = LUMA_TILE * (columns + spare_stride)
    chroma = rows * stride + CHROMA_TILE * rng.randrange(0, 4)
    size = chroma + rows * stride // 2 + (1 << 12)
    base0 = rng.randrange(1 << 8, 1 << 24) << 12
    base1 = base0 + (size + rng.randrange(1, 8) * 4096)
    assert base1 + size < MEMORY_SIZE
    return RefLayout((base0 >> 8, base1 >> 8), stride, chroma)


# frame store

class ReferenceRam(AxiRamWrite):
    """AxiRamWrite that answers SLVERR for bursts starting at chosen addresses, after storing their data."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_addresses = set()
        self.errors = 0

    async def _write(self, address, data):
        await super()._write(address, data)
        if address in self.error_addresses:
            self.errors += 1
            raise OSError(f"injected error response at 0x{address:010x}")


class FrameStore(uvm_component):
    """The reference memory: cocotbext-axi's AxiRamWrite with AW, W and B pauses, plus a write-master monitor.

    The monitor checks every burst against the list the test expects (address, length, fixed fields),
    full strobes, the outstanding-burst limit, and that nothing is written when no link frame is expected.
    """

    def build_phase(self):
        self.dut = cocotb.top
        bus = AxiWriteBus.from_prefix(self.dut, "axi")
        self.ram = ReferenceRam(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False, size=MEMORY_SIZE)
        for log in (self.ram.log, self.ram.aw_channel.log, self.ram.w_channel.log, self.ram.b_channel.log):
            log.setLevel("ERROR")
        self.violations = []
        self.expected = deque()
        self.bursts = []
        self.responses = []
        self.beats = 0
        self.outstanding = 0
        self.outstanding_max = 0

    def start_of_simulation_phase(self):
        self.monitor_task = cocotb.start_soon(self.monitor())

    def violation(self, text):
        if len(self.violations) < 20:
            self.logger.error(text)
        self.violations.append(text)

    def set_backpressure(self, aw=None, w=None, b=None, seed=5):
        for offset, (channel, kind) in enumerate(((self.ram.aw_channel, aw), (self.ram.w_channel, w),
                                                 (self.ram.b_channel, b))):
            if kind in (None, "none"):
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(pause_pattern(kind, random.Random(seed * 3 + offset)))

    def expect(self, bursts):
        self.expected.extend(bursts)

    def fail_bursts(self, addresses):
        """Answer SLVERR to the bursts that start at these addresses."""
        self.ram.error_addresses = set(addresses)

    def pending(self):
        return len(self.expected)

    def flush(self):
        self.expected.clear()

    def read(self, address, length):
        return self.ram.read(address, length)

    def scribble(self, layout, buffer, columns, rows, rng):
        """Fill a buffer's tiles with noise so that a tile the block never writes cannot pass."""
        for address, length in layout.bursts(buffer, columns, rows):
            self.ram.write(address, rng.integers(0, 256, (length + 1) * BEAT_BYTES, dtype=np.uint8).tobytes())

    def planes(self, layout, buffer, columns, rows):
        """The reconstruction held in a buffer, as whole-MB planes."""
        luma = np.zeros((16 * rows, 16 * columns), dtype=np.uint8)
        cb = np.zeros((8 * rows, 8 * columns), dtype=np.uint8)
        cr = np.zeros_like(cb)
        for mb_y in range(rows):
            for mb_x in range(columns):
                tile = np.frombuffer(self.ram.read(layout.luma_tile(buffer, mb_x, mb_y), LUMA_TILE), np.uint8)
                luma[16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16] = tile.reshape(16, 16)
                tile = np.frombuffer(self.ram.read(layout.chroma_tile(buffer, mb_x, mb_y), CHROMA_TILE), np.uint8)
                cb[8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8] = tile[:64].reshape(8, 8)
                cr[8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8] = tile[64:].reshape(8, 8)
        return {"Y": luma, "Cb": cb, "Cr": cr}

    async def monitor(self):
        dut = self.dut
        while True:
            if not (dut.axi_awvalid.value == 1 or dut.axi_wvalid.value == 1 or dut.axi_bvalid.value == 1):
                await First(RisingEdge(dut.axi_awvalid), RisingEdge(dut.axi_wvalid), RisingEdge(dut.axi_bvalid))
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.outstanding = 0
                continue
            now = cycles_now()
            if dut.axi_awvalid.value == 1 and dut.axi_awready.value == 1:
                self.address_handshake(now)
            if dut.axi_wvalid.value == 1 and dut.axi_wready.value == 1:
                self.beats += 1
                if value_of(dut.axi_wstrb) != (1 << BEAT_BYTES) - 1:
                    self.violation(f"WSTRB 0x{value_of(dut.axi_wstrb)} not all ones at cycle {now}")
            if dut.axi_bvalid.value == 1 and dut.axi_bready.value == 1:
                self.responses.append(now)
                self.outstanding -= 1

    def address_handshake(self, now):
        dut = self.dut
        address = value_of(dut.axi_awaddr)
        length = value_of(dut.axi_awlen)
        self.bursts.append((now, address, length))
        fixed = {"AWID": (value_of(dut.axi_awid), 0), "AWSIZE": (value_of(dut.axi_awsize), 4),
                 "AWBURST": (value_of(dut.axi_awburst), 1), "AWCACHE": (value_of(dut.axi_awcache), 0),
                 "AWPROT": (value_of(dut.axi_awprot), 0)}
        for name, (seen, wanted) in fixed.items():
            if seen != wanted:
                self.violation(f"{name} {seen} at cycle {now}, must be {wanted}")
        if not self.expected:
            self.violation(f"unexpected burst 0x{address:010x} length {length} at cycle {now}")
        else:
            wanted_address, wanted_length = self.expected.popleft()
            if (address, length) != (wanted_address, wanted_length):
                self.violation(f"burst {len(self.bursts) - 1} at 0x{address:010x} AWLEN {length}, expected "
                               f"0x{wanted_address:010x} AWLEN {wanted_length} (cycle {now})")
        self.outstanding += 1
        self.outstanding_max = max(self.outstanding_max, self.outstanding)
        if self.outstanding > MAX_OUTSTANDING:
            self.violation(f"{self.outstanding} bursts without accepted response at cycle {now}")


class LinkEnv(VencEnv):
    axi_agent = FrameStore


# prediction and motion estimation

def predict(reference, mb_x, mb_y, vector):
    """(luma 16x16, Cb 8x8, Cr 8x8) under the clamping rule of the specification, section "Record and prediction"."""
    mv_x, mv_y = vector
    luma = reference["Y"]
    rows = np.clip(16 * mb_y + np.arange(16) + mv_y, 0, luma.shape[0] - 1)
    columns = np.clip(16 * mb_x + np.arange(16) + mv_x, 0, luma.shape[1] - 1)
    parts = [luma[np.ix_(rows, columns)]]
    rows = np.clip(8 * mb_y + np.arange(8) + (mv_y >> 1), 0, reference["Cb"].shape[0] - 1)
    columns = np.clip(8 * mb_x + np.arange(8) + (mv_x >> 1), 0, reference["Cb"].shape[1] - 1)
    for name in ("Cb", "Cr"):
        parts.append(reference[name][np.ix_(rows, columns)])
    return tuple(np.ascontiguousarray(part, dtype=np.uint8) for part in parts)


def search_order(radius):
    """Candidate vectors, smaller first: by city-block length, then vertical, then horizontal component."""
    candidates = [(dx, dy) for dy in range(-radius, radius + 1) for dx in range(-radius, radius + 1)]
    return sorted(candidates, key=lambda vector: (abs(vector[0]) + abs(vector[1]), vector[1], vector[0]))


class MotionEstimator:
    """Full search of integer vectors within +-radius by luma SAD; the first of equal sums in search_order wins."""

    def __init__(self, radius=4):
        self.radius = radius
        self.order = search_order(radius)

    def search(self, padded, source_luma, mb_x, mb_y):
        """padded is the reference luma extended by radius samples on every side, as clamping extends it."""
        radius = self.radius
        window = padded[16 * mb_y:16 * mb_y + 16 + 2 * radius, 16 * mb_x:16 * mb_x + 16 + 2 * radius]
        sads = np.abs(sliding_window_view(window, (16, 16)) - source_luma.astype(np.int32)).sum(axis=(2, 3))
        best = None
        for dx, dy in self.order:
            sad = int(sads[dy + radius, dx + radius])
            if best is None or sad < best[0]:
                best = (sad, (dx, dy))
        return best[1]

    def records(self, source, reference, vectors=None):
        """Link records of a frame in raster order: source, best prediction with its vector, co-located prediction.

        vectors maps (mb_x, mb_y) to a vector that replaces the search result.
        """
        rows, columns = source["Y"].shape[0] // 16, source["Y"].shape[1] // 16
        padded = np.pad(reference["Y"].astype(np.int32), self.radius, mode="edge")
        result = []
        chosen = {}
        for mb_y in range(rows):
            for mb_x in range(columns):
                parts = mb_parts(source, mb_x, mb_y)
                vector = (vectors or {}).get((mb_x, mb_y))
                if vector is None:
                    vector = self.search(padded, parts[0], mb_x, mb_y)
                chosen[(mb_x, mb_y)] = vector
                result.append(link_record(parts, predict(reference, mb_x, mb_y, vector),
                                          predict(reference, mb_x, mb_y, (0, 0)), mb_x, mb_y,
                                          mb_x == 0 and mb_y == 0, vector))
        return result, chosen


def mb_parts(planes, mb_x, mb_y):
    return (planes["Y"][16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16],
            planes["Cb"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8],
            planes["Cr"][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8])


def link_record(source, prediction, colocated, mb_x, mb_y, sof, vector):
    """A 73-beat link record (interface manual, section "Record format")."""
    beats = [records.header_beat(mb_x, mb_y, sof, vector[0], vector[1])]
    for part in (source, prediction, colocated):
        for plane in part:
            beats += records.pack_samples(plane)
    return records.Record(mb_x, mb_y, bool(sof), beats, len(beats) - 1)


def grey_reference(columns, rows):
    return {"Y": np.full((16 * rows, 16 * columns), 128, np.uint8),
            "Cb": np.full((8 * rows, 8 * columns), 128, np.uint8),
            "Cr": np.full((8 * rows, 8 * columns), 128, np.uint8)}


# test pictures

def link_table(base, quality):
    """An Annex K table scaled to a quality, with every entry at least 2 as the link mode requires."""
    return [max(2, entry) for entry in scaled_table(base, quality)]


def link_banks(quality0, quality1):
    return [[link_table(ANNEX_K_LUMA, quality0), link_table(ANNEX_K_CHROMA, quality0)],
            [link_table(ANNEX_K_LUMA, quality1), link_table(ANNEX_K_CHROMA, quality1)]]


def noise_planes(width, height, rng):
    columns, rows = mb_grid(width, height)
    planes = {"Y": rng.integers(0, 256, (16 * rows, 16 * columns)),
              "Cb": rng.integers(0, 256, (8 * rows, 8 * columns)),
              "Cr": rng.integers(0, 256, (8 * rows, 8 * columns))}
    return crop_and_pad({name: plane.astype(np.uint8) for name, plane in planes.items()}, width, height)


def blurred_noise(shape, rng, spread=1.0):
    rows, columns = shape
    noise = rng.integers(0, 256, (rows + 2, columns + 2)).astype(np.float64)
    total = sum(noise[dy:dy + rows, dx:dx + columns] for dy in range(3) for dx in range(3)) / 9
    return 128 + spread * (total - 128)


def texture(shape, rng, spread=2.5):
    rows, columns = shape
    y, x = np.mgrid[0:rows, 0:columns]
    fx, fy = rng.uniform(0.04, 0.2, 2)
    wave = 40 * np.sin(fx * x + rng.uniform(0, 6)) * np.cos(fy * y + rng.uniform(0, 6))
    return np.clip(np.rint(blurred_noise(shape, rng, spread) + wave), 0, 255).astype(np.uint8)


def pattern_block(kind, rng, size=16):
    """A luma MB that one intra mode predicts well: stripes along either axis, a plane, or flat."""
    values = rng.integers(20, 236, size)
    if kind == "vertical":
        return np.tile(values, (size, 1)).astype(np.uint8)
    if kind == "horizontal":
        return np.tile(values[:, None], (1, size)).astype(np.uint8)
    if kind == "ramp":
        y, x = np.mgrid[0:size, 0:size]
        a, b = rng.choice([-5, -3, 3, 5], 2)
        return np.clip(128 + a * (x - size // 2) + b * (y - size // 2), 0, 255).astype(np.uint8)
    if kind == "flat":
        return np.full((size, size), int(values[0]), np.uint8)
    raise ValueError(f"unknown pattern {kind}")


ROLES = ("vertical", "horizontal", "ramp", "pan", "flat", "pan")


class LinkScene:
    """A sequence of 4:2:0 frames: panning texture, fixed intra patterns, and MBs of fresh noise.

    Roles are assigned per MB. Pattern MBs stay still from frame to frame, pan MBs show a texture
    moved by pan samples per frame, and after the first frame fresh MBs of new noise appear.
    """

    def __init__(self, width, height, rng, pan=(2, 1), fresh=1, roles=ROLES):
        self.width, self.height = width, height
        self.columns, self.rows = mb_grid(width, height)
        self.rng = rng
        self.pan = pan
        self.fresh = fresh
        self.margin = 64
        shape = (16 * self.rows, 16 * self.columns)
        self.world = texture((shape[0] + 2 * self.margin, shape[1] + 2 * self.margin), rng)
        self.world_chroma = [texture((shape[0] // 2 + self.margin, shape[1] // 2 + self.margin), rng, 1.0)
                             for _ in range(2)]
        self.roles = {(x, y): roles[(x + 2 * y) % len(roles)] for y in range(self.rows) for x in range(self.columns)}
        self.patterns = {position: pattern_block(role, rng) for position, role in self.roles.items() if role != "pan"}
        self.pattern_chroma = {position: rng.integers(40, 216, 2) for position in self.patterns}

    def frame(self, number):
        margin = self.margin
        offset_x = int(np.clip(margin + self.pan[0] * number, 0, 2 * margin))
        offset_y = int(np.clip(margin + self.pan[1] * number, 0, 2 * margin))
        rows, columns = 16 * self.rows, 16 * self.columns
        luma = self.world[offset_y:offset_y + rows, offset_x:offset_x + columns].copy()
        chroma = [plane[offset_y // 2:offset_y // 2 + rows // 2, offset_x // 2:offset_x // 2 + columns // 2].copy()
                  for plane in self.world_chroma]
        for (x, y), block in self.patterns.items():
            luma[16 * y:16 * y + 16, 16 * x:16 * x + 16] = block
            for plane, value in zip(chroma, self.pattern_chroma[(x, y)]):
                plane[8 * y:8 * y + 8, 8 * x:8 * x + 8] = value
        if number:
            for _ in range(self.fresh):
                x, y = int(self.rng.integers(0, self.columns)), int(self.rng.integers(0, self.rows))
                luma[16 * y:16 * y + 16, 16 * x:16 * x + 16] = self.rng.integers(0, 256, (16, 16))
                for plane in chroma:
                    plane[8 * y:8 * y + 8, 8 * x:8 * x + 8] = self.rng.integers(0, 256, (8, 8))
        return crop_and_pad({"Y": luma, "Cb": chroma[0], "Cr": chroma[1]}, self.width, self.height)


def crop_and_pad(planes, width, height):
    """Replicate the last picture row and column into the rest of the last MBs, as a sender fills them."""
    shapes = records.picture_shapes(width, height, records.CHROMA_420)
    result = {}
    for name, plane in planes.items():
        rows, columns = shapes[name]
        picture = plane[:rows, :columns]
        result[name] = np.pad(picture, ((0, plane.shape[0] - rows), (0, plane.shape[1] - columns)),
                              mode="edge").astype(np.uint8)
    return result


def moved_source(reference, vectors, rng, noise=2):
    """A source frame whose MB (x, y) is the reference predicted with vectors[(x, y)], plus a little noise."""
    rows, columns = reference["Y"].shape[0] // 16, reference["Y"].shape[1] // 16
    planes = {name: np.zeros_like(plane) for name, plane in reference.items()}
    for mb_y in range(rows):
        for mb_x in range(columns):
            parts = predict(reference, mb_x, mb_y, vectors[(mb_x, mb_y)])
            for (name, top, left, size), part in zip((("Y", 16 * mb_y, 16 * mb_x, 16), ("Cb", 8 * mb_y, 8 * mb_x, 8),
                                                      ("Cr", 8 * mb_y, 8 * mb_x, 8)), parts):
                jitter = rng.integers(-noise, noise + 1, part.shape) if noise else 0
                planes[name][top:top + size, left:left + size] = np.clip(part.astype(np.int32) + jitter, 0, 255)
    return planes


# link frames

@dataclass
class LinkSpec:
    """One link frame: its registers, source planes and, once built, its records."""

    width: int
    height: int
    planes: dict
    rows_per_slice: int = 1
    budget: int = 0xFFFFFFFF
    lambda_: int = 256
    vrange: tuple = (16, 16)
    refresh: int = 0
    adapt: int = 0
    qbank: int = 0
    chroma: int = records.CHROMA_420
    mode: int = regs.MODE_LINK
    layout: RefLayout = RefLayout()
    records: list = None
    vectors: dict = None

    def grid(self):
        return mb_grid(self.width, self.height)

    def desc(self):
        return {
            "mode": self.mode,
            "chroma": self.chroma,
            "adapt": self.adapt,
            "qbank": self.qbank,
            "width": self.width,
            "height": self.height,
            "rows_per_slice": self.rows_per_slice,
            "budget": self.budget,
            "lambda": self.lambda_,
            "vrange_horizontal": self.vrange[0],
            "vrange_vertical": self.vrange[1],
            "refresh": self.refresh,
            "ref_base0": self.layout.bases[0],
            "ref_base1": self.layout.bases[1],
            "ref_stride": self.layout.stride,
            "ref_chroma": self.layout.chroma,
        }

    def slices(self):
        columns, rows = self.grid()
        return [columns * min(self.rows_per_slice, rows - top) for top in range(0, rows, self.rows_per_slice)]

    def label(self):
        return f"link {self.width}x{self.height} rows/slice {self.rows_per_slice} lambda {self.lambda_}"


@dataclass
class LinkOutcome:
    result: object
    first: int
    buffer: int | None
    start: int
    end: int


class Coverage:
    """MB types and intra modes of the model's decisions over the frames of a test."""

    def __init__(self):
        self.types = Counter()
        self.modes = Counter()

    def add(self, decisions):
        for decision in decisions:
            self.types[decision.kind] += 1
            for mode in decision.modes:
                self.modes[INTRA_MODES[mode]] += 1

    def missing(self):
        return [name for name in MB_TYPES if not self.types[name]] + \
            [f"intra {name}" for name in INTRA_MODES if not self.modes[name]]

    def summary(self):
        return ", ".join(f"{name} {self.types[name]}" for name in MB_TYPES) + "; modes " + \
            ", ".join(f"{name} {self.modes[name]}" for name in INTRA_MODES)


def check_link_packets(packets, frame_num, label):
    """Packet framing of the specification, section "Packets", independent of the model's bytes."""
    assert packets, f"{label}: no packets"
    for index, (tuser, data) in enumerate(packets):
        kind = tuser & 0xF
        wanted = PKT_LINK_HEADER if index == 0 else PKT_LINK_SLICE
        assert kind == wanted, f"{label}: packet {index} TUSER kind {kind}, expected {wanted}"
        assert (tuser >> 4) & 0xFFFF == frame_num, f"{label}: packet {index} TUSER frame {(tuser >> 4) & 0xFFFF}"
        assert (tuser >> 20) & 0x1FF == max(index - 1, 0), f"{label}: packet {index} TUSER slice"
        sync = bytes((0x4A, 0x56, 0 if index == 0 else 1))
        assert data[:3] == sync, f"{label}: packet {index} starts {data[:3].hex()}"
        assert int.from_bytes(data[3:5], "big") == frame_num, f"{label}: packet {index} frame number"
        crc = zlib.crc32(data[:-4]) & 0xFFFFFFFF
        assert int.from_bytes(data[-4:], "big") == crc, f"{label}: packet {index} CRC"
        if index:
            assert int.from_bytes(data[5:7], "big") == index - 1, f"{label}: slice packet {index} index field"
            length = int.from_bytes(data[-8:-4], "big")
            assert length == len(data) - 16, f"{label}: slice packet {index} length field {length}, " \
                f"{len(data) - 16} data bytes"


def first_plane_difference(seen, wanted):
    """'plane (row, column) seen/wanted' of the first differing sample, or None."""
    for name in ("Y", "Cb", "Cr"):
        a, b = np.asarray(seen[name]), np.asarray(wanted[name])
        if a.shape != b.shape:
            return f"{name} shape {a.shape}, expected {b.shape}"
        where = np.argwhere(a != b)
        if len(where):
            row, column = where[0]
            size = 16 if name == "Y" else 8
            return (f"{name} sample ({row}, {column}) of MB ({column // size}, {row // size}): "
                    f"{a[row, column]}, expected {b[row, column]} ({len(where)} samples differ)")
    return None


class LinkTest(VencTest):
    """Link-mode base test: register programming, the model, the frame store and per-frame checks."""

    env_class = LinkEnv

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()
        self.store = self.env.axi
        self.coverage = Coverage()

    def check_phase(self):
        assert not self.bs.violations, f"bitstream rule violations: {self.bs.violations[:3]}"
        assert not self.store.violations, f"reference write violations: {self.store.violations[:3]}"
        assert not self.store.pending(), f"{self.store.pending()} expected bursts never issued, first at " \
            f"0x{self.store.expected[0][0]:010x}"

    def fresh_model(self):
        super().fresh_model()
        self.link_model = LinkModel()
        self.written = None
        self.written_layout = None
        self.last_size = None
        self.intra_pending = True

    def backpressure(self, kind, seed):
        """One kind of pauses on the record input, the bitstream output and AW, W and B."""
        self.rec.set_gaps(kind if kind != "stall" else "bursty", seed=seed)
        self.bs.set_backpressure(kind if kind != "stall" else "bursty", seed=seed + 1)
        self.store.set_backpressure(aw=kind, w=kind, b=kind, seed=seed + 2)

    def no_backpressure(self):
        self.rec.set_gaps("none")
        self.bs.set_backpressure("none")
        self.store.set_backpressure()

    # registers

    async def program_link(self, spec):
        await self.apb.write(regs.CTRL, regs.ctrl(spec.mode, spec.chroma, spec.adapt, spec.qbank))
        await self.apb.write(regs.SIZE, regs.size(spec.width, spec.height))
        await self.apb.write(regs.SLICE, spec.rows_per_slice)
        await self.apb.write(regs.BUDGET, spec.budget)
        await self.apb.write(regs.LAMBDA, spec.lambda_)
        await self.apb.write(regs.REFRESH, spec.refresh)
        await self.apb.write(regs.VRANGE, spec.vrange[0] | (spec.vrange[1] << 16))
        await self.apb.write(regs.REF_BASE0, spec.layout.bases[0])
        await self.apb.write(regs.REF_BASE1, spec.layout.bases[1])
        await self.apb.write(regs.REF_STRIDE, spec.layout.stride)
        await self.apb.write(regs.REF_CHROMA, spec.layout.chroma)

    # reference and records

    def reference_for(self, spec):
        """The planes the motion estimator searches: the buffer the last accepted link frame wrote."""
        columns, rows = spec.grid()
        if self.written is None:
            return grey_reference(columns, rows)
        return self.store.planes(self.written_layout, self.written, columns, rows)

    def build_records(self, spec, estimator=None, reference=None):
        estimator = estimator or MotionEstimator()
        reference = self.reference_for(spec) if reference is None else reference
        spec.records, chosen = estimator.records(spec.planes, reference, spec.vectors)
        self.link_model.check_predictions(spec, reference, chosen)
        return reference, chosen

    # model

    def dry_link(self, spec, budget):
        """The model's result for a frame at another budget, without advancing the model."""
        trial = copy.deepcopy(spec)
        trial.budget = budget
        return copy.deepcopy(self.encoder).encode_frame(trial.desc(), copy.deepcopy(self.qt), trial.records)

    def unconstrained_bits(self, spec):
        """Largest slice packet of a frame in bits with no budget, and the frame's F."""
        result = self.dry_link(spec, 0xFFFFFFFF)
        assert not result.rejected, f"{spec.label()}: the model rejects the unconstrained frame"
        return max(8 * len(data) for _, data in result.packets[1:]), result.fb_bound

    def decisions(self, outcome):
        return self.link_model.decisions(outcome.result)

    # frames

    async def link_frame(self, spec, label=None):
        """Program, model, send and receive one link frame whose records are built, then check it."""
        label = label or spec.label()
        columns, rows = spec.grid()
        await self.program_link(spec)
        status = await self.status()
        if self.written is not None:
            assert bool(status & STATUS_REF_BUF) == bool(self.written), \
                f"{label}: STATUS.REF_BUF {int(bool(status & STATUS_REF_BUF))}, last written buffer {self.written}"
        result = self.link_model.encode(self, spec)
        for name in regs.EVENT_NAMES:
            low, high = result.event_range(name)
            self.counts[name][0] += low
            self.counts[name][1] += high

        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, label)
        target = None
        snapshot = None
        if not result.rejected:
            target = 0 if self.written is None else 1 - self.written
            self.store.scribble(spec.layout, target, columns, rows, self.np_rng)
            self.store.expect(spec.layout.bursts(target, columns, rows))
            if self.written is not None:
                snapshot = self.store.planes(self.written_layout, self.written, columns, rows) \
                    if self.written_layout.fits(columns, rows) else None
        bursts_before = len(self.store.bursts)
        responses_before = len(self.store.responses)

        start = cycles_now()
        self.rec.send_beats(records.beat_stream(spec.records))
        await self.finish_link(result, first, label)
        packets = self.bs.packets[first:first + len(result.packets)]
        end = max([packet.last_cycle for packet in packets] + self.store.responses[responses_before:] + [start])
        outcome = LinkOutcome(result, first, target, start, end)

        status = await self.status()
        if result.rejected:
            assert not packets, f"{label}: {len(packets)} packets from a rejected frame"
            assert len(self.store.bursts) == bursts_before, f"{label}: a rejected frame wrote the reference"
            if self.written is not None:
                assert bool(status & STATUS_REF_BUF) == bool(self.written), f"{label}: REF_BUF changed on rejection"
            assert bool(status & STATUS_INTRA_REQ) == self.intra_pending, \
                f"{label}: STATUS.INTRA_REQ {int(bool(status & STATUS_INTRA_REQ))} after a rejected frame, " \
                f"expected {int(self.intra_pending)}"
            assert status == self.encoder.status(), \
                f"{label}: STATUS 0x{status:08x}, model 0x{self.encoder.status():08x}"
            return outcome

        await self.check_link_frame(spec, outcome, packets, status, snapshot, bursts_before, responses_before, label)
        return outcome

    def first_mb_difference(self, seen, result):
        """The first MB whose decoded syntax differs between the block's packets and the model's decisions."""
        decoder = copy.deepcopy(self.link_model.decoder)
        try:
            decoder.decode_frame(seen)
        except link_decoder.LinkError as error:
            return f"and the model decoder refuses the block's packets: {error}"
        modes = iter(decoder.modes)
        for index, (mb_type, decision) in enumerate(zip(decoder.mb_types, result.decisions)):
            seen_modes = tuple(next(modes)) if mb_type == link.MB_INTRA else None
            wanted_modes = tuple(decision.modes) if decision.mb_type == link.MB_INTRA else None
            if mb_type != decision.mb_type or seen_modes != wanted_modes:
                return (f"first at MB {index} ({decision.x}, {decision.y}): type {mb_type} modes {seen_modes}, "
                        f"model {decision.type_name} modes {wanted_modes} mv {decision.mv} costs {decision.costs} "
                        f"bits {decision.candidate_bits} allowed {decision.allowed}")
        return f"with the same MB types and modes, slice bits {decoder.slice_bits}, model {result.slice_bits}"

    @staticmethod
    def describe_mb(result, difference):
        """The model's decision of the MB that a plane difference names."""
        if "of MB (" not in difference:
            return ""
        mb_x, mb_y = (int(value) for value in difference.split("of MB (")[1].split(")")[0].split(", "))
        decision = result.decisions[mb_y * result.columns + mb_x]
        modes = f" modes {decision.modes}" if decision.type_name == "intra" else ""
        return f"model decision {decision.type_name}{modes} mv {decision.mv}"

    async def finish_link(self, result, first, label):
        """Wait for the frame's records to be taken and its packets to leave, failing once nothing moves."""
        wanted = first + len(result.packets)
        progress = None
        since = cycles_now()
        while len(self.bs.packets) < wanted or not self.rec.source.idle():
            await ClockCycles(self.dut.clk, 200)
            state = (len(self.bs.packets), self.rec.accepted_beats, len(self.store.bursts), len(self.store.responses))
            if state != progress:
                progress, since = state, cycles_now()
            elif cycles_now() - since > STALL_LIMIT:
                event = await self.read_reg(regs.EVENT)
                status = await self.status()
                raise AssertionError(
                    f"{label}: nothing moved for {STALL_LIMIT} cycles with {len(self.bs.packets) - first} of "
                    f"{len(result.packets)} packets out, model {'rejects' if result.rejected else 'accepts'}, "
                    f"EVENT {self.describe_events(event)}, STATUS 0x{status:02x}")
        if result.rejected:
            await ClockCycles(self.dut.clk, 50)
        else:
            await self.wait_quiet()

    async def check_link_frame(self, spec, outcome, packets, status, snapshot, bursts_before, responses_before,
                               label):
        result = outcome.result
        columns, rows = spec.grid()
        seen = [(packet.tuser, packet.data) for packet in packets]
        check_link_packets(seen, result.frame_num, label)
        for tuser, data in seen[1:]:
            assert 8 * len(data) <= spec.budget, \
                f"{label}: slice {(tuser >> 20) & 0x1FF} has {8 * len(data)} bits, budget {spec.budget}"

        # reference writes
        bursts = len(self.store.bursts) - bursts_before
        responses = len(self.store.responses) - responses_before
        assert bursts == 2 * columns * rows, f"{label}: {bursts} bursts, expected {2 * columns * rows}"
        assert responses == bursts, f"{label}: frame closed with {responses} of {bursts} responses accepted"
        assert not self.store.pending(), f"{label}: {self.store.pending()} bursts never issued"
        assert bool(status & STATUS_REF_BUF) == bool(outcome.buffer), \
            f"{label}: STATUS.REF_BUF {int(bool(status & STATUS_REF_BUF))}, the frame wrote buffer {outcome.buffer}"
        assert not status & STATUS_INTRA_REQ, f"{label}: STATUS.INTRA_REQ still set after an accepted frame"

        # packets against the model, and the drift-free invariant on the block's own packets
        failures = []
        if seen != [(tuser, bytes(data)) for tuser, data in result.packets]:
            failures.append(f"packets differ from the model's, {self.first_mb_difference(seen, result)}")
        stored = self.store.planes(spec.layout, outcome.buffer, columns, rows)
        try:
            decoded = self.link_model.decode(seen)
        except link_decoder.LinkError as error:
            failures.append(f"the model decoder refuses the packets: {error}")
            decoded = self.link_model.decode(result.packets)
        difference = first_plane_difference(stored, decoded)
        if difference is not None:
            failures.append(f"frame store against the model decoder: {difference}, "
                            f"{self.describe_mb(result, difference)}")
        difference = first_plane_difference(self.link_model.reconstruction(result), decoded)
        if difference is not None:
            failures.append(f"model encoder against model decoder: {difference}")
        assert not failures, f"{label}: " + "; ".join(failures)
        if snapshot is not None:
            difference = first_plane_difference(
                self.store.planes(self.written_layout, self.written, columns, rows), snapshot)
            assert difference is None, f"{label}: the reference buffer changed while the frame ran: {difference}"

        # registers
        fb_bound = await self.read_reg(regs.FB_BOUND)
        assert fb_bound == result.fb_bound, f"{label}: FB_BOUND {fb_bound}, model {result.fb_bound}"
        slice_bits = await self.read_reg(regs.SLICE_BITS)
        assert slice_bits == result.slice_bits[-1], \
            f"{label}: SLICE_BITS {slice_bits}, model {result.slice_bits[-1]} for the last slice"
        packed = int.from_bytes(seen[-1][1][-8:-4], "big")
        assert packed == -(-slice_bits // 8), f"{label}: {packed} data bytes in the last slice, SLICE_BITS {slice_bits}"

        decisions = self.link_model.decisions(result)
        assert len(decisions) == columns * rows, f"{label}: {len(decisions)} decisions for {columns * rows} MBs"
        intra_frame = self.intra_pending or (spec.width, spec.height) != self.last_size
        assert result.intra_frame == intra_frame, f"{label}: the model codes an intra frame: {result.intra_frame}"
        assert result.ref_buf == outcome.buffer, f"{label}: the model writes buffer {result.ref_buf}"
        if intra_frame:
            kinds = Counter(decision.kind for decision in decisions)
            assert not kinds["skip"] and not kinds["inter"], f"{label}: an intra frame has {dict(kinds)}"
        assert status == self.encoder.status(), f"{label}: STATUS 0x{status:08x}, model 0x{self.encoder.status():08x}"
        self.coverage.add(decisions)
        self.written = outcome.buffer
        self.written_layout = spec.layout
        self.last_size = (spec.width, spec.height)
        self.intra_pending = False


@dataclass
class Decision:
    kind: str
    modes: tuple = ()
    vector: tuple = (0, 0)


class LinkModel:
    """The link-mode model of jv_model, as the tests use it."""

    def __init__(self):
        self.link = link
        self.decoder = link_decoder.LinkDecoder()

    def encode(self, test, spec):
        return test.encoder.encode_frame(spec.desc(), copy.deepcopy(test.qt), spec.records)

    def decode(self, packets):
        return self.decoder.decode_frame(packets)

    def reconstruction(self, result):
        return result.reconstruction

    def decisions(self, result):
        """One Decision per MB; modes only for intra MBs."""
        return [Decision(item.type_name, tuple(item.modes) if item.type_name == "intra" else (), tuple(item.mv))
                for item in result.decisions]

    def check_predictions(self, spec, reference, chosen):
        """The model's predict and make_link_record against the motion estimator's own."""
        for record in spec.records:
            mb_x, mb_y = record.mcu_x, record.mcu_y
            vector = chosen[(mb_x, mb_y)]
            prediction = self.link.predict(reference, mb_x, mb_y, vector)
            for name, mine, wanted in zip(("Y", "Cb", "Cr"), predict(reference, mb_x, mb_y, vector), prediction):
                assert np.array_equal(mine, np.asarray(wanted)), \
                    f"predict of MB ({mb_x}, {mb_y}) vector {vector}: {name} differs from the model's"
            colocated = self.link.predict(reference, mb_x, mb_y, (0, 0))
            wanted = self.link.make_link_record(spec.planes, prediction, colocated, mb_x, mb_y, record.sof, vector)
            assert wanted.beats == record.beats, f"record of MB ({mb_x}, {mb_y}) differs from make_link_record"

