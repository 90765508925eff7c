"""Link-mode environment: the frame store on the reference write master, motion estimation and link frames."""

import copy
import random
import zlib
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from numpy.lib.stride_tricks import sliding_window_view
from pyuvm import uvm_component

from venc_agents import ApbAgent, BitstreamAgent, LossAgent, RecordAgent, cycles_now, value_of
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, VencEnv, VencTest, regs, scaled_table
from venc_scoreboard import Scoreboard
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
MAP_ROWS = 136
# jv_md decides at most this many MBs ahead of the look-ups of jv_pack
SWITCH_WITHIN_MBS = 8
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

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


class ReferenceRam(AxiRamWrite):
    """AxiRamWrite that answers an error for bursts starting at chosen addresses, after storing their data.

    error_addresses maps a burst address to its response, SLVERR or DECERR; failed lists the addresses
    answered with an error, in response order.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_addresses = {}
        self.errors = 0
        self.failed = []
        self.response = None
        send = self.b_channel.send

        async def send_response(response):
            # cocotbext-axi answers SLVERR for a failed write, DECERR is set here
            if self.response is not None:
                response.bresp = self.response[1]
                self.failed.append(self.response[0])
                self.response = None
            await send(response)

        self.b_channel.send = send_response

    async def _write(self, address, data):
        await super()._write(address, data)
        if address in self.error_addresses:
            self.errors += 1
            self.response = (address, self.error_addresses[address])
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
        self.strays = []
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

    def fail_bursts(self, addresses, response=RESP_SLVERR):
        """Answer an error to the bursts that start at these addresses, or at the keys of a dict of responses."""
        if isinstance(addresses, dict):
            self.ram.error_addresses = dict(addresses)
        else:
            self.ram.error_addresses = {address: response for address in addresses}

    async def stray(self, response):
        """A write response that answers no burst; only valid while no burst waits for its response."""
        item = self.ram.b_channel._transaction_obj()
        item.bid = 0
        item.bresp = response
        await self.ram.b_channel.send(item)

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
                if self.outstanding:
                    self.responses.append(now)
                    self.outstanding -= 1
                else:
                    self.strays.append((now, value_of(dut.axi_bresp)))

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


class Deferred:
    """A packet whose expected bytes are known only after the frame, caught for the test to compare."""

    def __init__(self, label):
        self.label = label
        self.packet = None


class LinkScoreboard(Scoreboard):
    """The scoreboard, plus placeholders for packets that the test compares itself once the frame is over."""

    def build_phase(self):
        super().build_phase()
        self.deferred = []

    def defer(self, count, label=""):
        items = [Deferred(label) for _ in range(count)]
        self.expected.extend(items)
        self.deferred.extend(items)
        return items

    def write(self, packet):
        if self.expected and isinstance(self.expected[0], Deferred):
            self.expected.popleft().packet = packet
            return
        super().write(packet)

    def settle(self, items):
        for item in items:
            self.deferred.remove(item)

    def check_phase(self):
        super().check_phase()
        assert not self.deferred, f"{len(self.deferred)} deferred packets never compared, first: " \
            f"{self.deferred[0].label}"


class LinkEnv(VencEnv):
    axi_agent = FrameStore

    def build_phase(self):
        self.apb = ApbAgent("apb", self)
        self.rec = RecordAgent("rec", self)
        self.bs = BitstreamAgent("bs", self)
        self.loss = LossAgent("loss", self)
        self.axi = self.axi_agent("axi", self)
        self.scoreboard = LinkScoreboard("scoreboard", self)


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
    write_errors: dict = None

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
class FramePlan:
    """What the test expects of one link frame before it runs, and where its output starts."""

    spec: object
    label: str
    parity: object
    result: object
    before: object
    first: int
    deferred: list = None
    buffer: int | None = None
    scribble: dict = None
    snapshot: dict = None
    planned: dict = field(default_factory=dict)
    bursts_before: int = 0
    responses_before: int = 0
    failed_before: int = 0
    start: int = 0
    bursts_after: int | None = None
    responses_after: int | None = None


@dataclass
class LinkOutcome:
    result: object
    first: int
    buffer: int | None
    start: int
    end: int
    lost_rows: list = None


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


def first_plane_difference(seen, wanted, mbs=None):
    """'plane (row, column) seen/wanted' of the first differing sample, or None.

    mbs, when given, holds one flag per MB in raster order, and only flagged MBs are compared.
    """
    for name in ("Y", "Cb", "Cr"):
        a, b = np.asarray(seen[name]), np.asarray(wanted[name])
        if a.shape != b.shape:
            return f"{name} shape {a.shape}, expected {b.shape}"
        differ = a != b
        if mbs is not None:
            size = 16 if name == "Y" else 8
            flags = np.asarray(mbs, dtype=bool).reshape(a.shape[0] // size, a.shape[1] // size)
            differ &= np.kron(flags, np.ones((size, size), dtype=bool))
        where = np.argwhere(differ)
        if len(where):
            row, column = where[0]
            size = 16 if name == "Y" else 8
            return (f"{name} sample ({row}, {column}) of MB ({column // size}, {row // size}): "
                    f"{a[row, column]}, expected {b[row, column]} ({len(where)} samples differ)")
    return None


def burst_plan(layout, buffer, columns, result):
    """(address, AWLEN) of the bursts of the MBs that the model writes, in the order the block must issue them."""
    order = []
    for position, written in enumerate(result.written):
        if written:
            mb_y, mb_x = divmod(position, columns)
            order.append((layout.luma_tile(buffer, mb_x, mb_y), LUMA_TILE // BEAT_BYTES - 1))
            order.append((layout.chroma_tile(buffer, mb_x, mb_y), CHROMA_TILE // BEAT_BYTES - 1))
    return order


def default_switch(packets, label):
    """Index of the first slice whose header names the default set in a frame of another set, or None."""
    frame_set = packets[0][1][139]
    sets = [data[7] for _, data in packets[1:]]
    if frame_set == 0:
        return None
    switch = next((index for index, value in enumerate(sets) if value == 0), None)
    if switch is not None:
        assert all(value == 0 for value in sets[switch:]), f"{label}: slice sets {sets} go back to set {frame_set}"
    return switch


def prediction_rows(mb_y, mv_y, rows):
    """MB rows that the luma prediction of an MB reads (specification, section "Reference map and region checks")."""
    top = int(np.clip(16 * mb_y + mv_y, 0, 16 * rows - 1)) // 16
    bottom = int(np.clip(16 * mb_y + 15 + mv_y, 0, 16 * rows - 1)) // 16
    return list(range(top, bottom + 1))


def slice_differences(result, decoder):
    """Where the decoder's view of each slice disagrees with the model's: MBs decoded and how the slice ended."""
    failures = []
    for wanted, found in zip(result.slices, decoder.slices):
        if wanted.kind == "parity":
            if found.mbs < wanted.whole_mbs:
                failures.append(f"slice {wanted.index}: {found.mbs} MBs decoded before the parity error, "
                                f"model {wanted.whole_mbs}")
        elif (found.mbs, found.end == "whole") != (wanted.coded, wanted.kind == "whole"):
            failures.append(f"slice {wanted.index}: decoder {found.mbs} MBs ({found.end}), model {wanted.coded} "
                            f"({wanted.kind})")
    return failures


def decodable_positions(result, decoder):
    """MBs that the decoder decoded and the model packed whole."""
    flags = list(decoder.decoded)
    for outcome in result.slices:
        for position in outcome.positions():
            if position >= outcome.first + outcome.whole_mbs:
                flags[position] = False
    return flags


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
        self.map_valid = [False] * MAP_ROWS
        self.map_pending = set()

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

    async def link_frame(self, spec, label=None, parity=None):
        """Program, model, send and receive one link frame whose records are built, then check it.

        spec.write_errors maps (mb_x, mb_y, "luma" or "chroma") to the response of that tile's burst. parity
        names the code table entries (table, symbol) of the frame's set whose parity the test has broken.
        Which slice then first uses the default set depends on the pipeline, so it is read from the block's
        slice headers, and the frame's packets are compared with the model once the frame is over.
        """
        label = label or spec.label()
        await self.program_link(spec)
        await self.check_ref_buf(label)
        plan = self.plan_frame(spec, label, parity)
        self.rec.send_beats(records.beat_stream(spec.records))
        await self.finish_link(plan.result, plan.first, label)
        status = await self.status()
        return await self.close_frame(plan, status)

    async def link_pair(self, first_spec, make_second, label=None):
        """A frame cut short by the start-of-frame record of the next, and that next frame.

        make_second(reference) returns the second frame's spec with its records built from the reference
        that the first frame leaves in the frame store, which the model knows before the frame runs.
        """
        label = label or first_spec.label()
        columns, rows = first_spec.grid()
        await self.program_link(first_spec)
        await self.check_ref_buf(label)
        first = self.plan_frame(first_spec, f"{label}, first frame", None)
        assert not first.result.rejected and not first.planned, f"{label}: the first frame must be accepted " \
            "and free of write errors"
        reference = {name: plane.copy() for name, plane in first.scribble.items()}
        for position, written in enumerate(first.result.written):
            if written:
                mb_y, mb_x = divmod(position, columns)
                for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
                    area = (slice(size * mb_y, size * mb_y + size), slice(size * mb_x, size * mb_x + size))
                    reference[name][area] = first.result.reconstruction[name][area]
        # the second frame writes the buffer that the first was predicted from
        first.snapshot = None
        second_spec = make_second(reference)
        second = self.plan_frame(second_spec, f"{label}, second frame", None, previous=first)
        first.bursts_after = second.bursts_before
        first.responses_after = second.responses_before

        self.rec.send_beats(records.beat_stream(first_spec.records) + records.beat_stream(second_spec.records))
        await self.bs.wait_packets(first.first + 1)
        await self.program_link(second_spec)
        await self.finish_link(first.result, first.first, label, quiet=False)
        await self.finish_link(second.result, second.first, label)
        status = await self.status()
        first_outcome = await self.close_frame(first, None)
        second_outcome = await self.close_frame(second, status)
        return first_outcome, second_outcome, reference

    async def check_ref_buf(self, label):
        status = await self.status()
        if self.written is not None:
            assert bool(status & STATUS_REF_BUF) == bool(self.written), \
                f"{label}: STATUS.REF_BUF {int(bool(status & STATUS_REF_BUF))}, last written buffer {self.written}"

    def plan_frame(self, spec, label, parity, previous=None):
        """The model's result, the expected packets and bursts, and the frame store prepared for one frame."""
        columns, rows = spec.grid()
        before = copy.deepcopy(self.encoder) if parity else None
        result = self.link_model.encode(self, spec, parity_fail=parity)
        plan = FramePlan(spec, label, parity, result, before, len(self.bs.packets))
        if previous is not None:
            plan.first = previous.first + len(previous.result.packets)
        if parity:
            plan.deferred = self.scoreboard.defer(len(result.packets), label)
        else:
            self.scoreboard.expect(result.packets, label)
        written_buffer = self.written if previous is None else previous.buffer
        if not result.rejected:
            plan.buffer = 0 if written_buffer is None else 1 - written_buffer
            self.store.scribble(spec.layout, plan.buffer, columns, rows, self.np_rng)
            plan.scribble = self.store.planes(spec.layout, plan.buffer, columns, rows)
            if result.aborted:
                # the MBs decided before a header parity error may or may not be written
                self.store.expect(spec.layout.bursts(plan.buffer, columns, rows))
            else:
                self.store.expect(burst_plan(spec.layout, plan.buffer, columns, result))
            plan.planned = self.plan_write_errors(spec, plan.buffer, result, label)
            if previous is None and self.written is not None and self.written_layout.fits(columns, rows):
                plan.snapshot = self.store.planes(self.written_layout, self.written, columns, rows)
        plan.bursts_before = len(self.store.bursts) if previous is None else \
            previous.bursts_before + 2 * sum(previous.result.written)
        plan.responses_before = len(self.store.responses) if previous is None else \
            previous.responses_before + 2 * sum(previous.result.written)
        plan.failed_before = len(self.store.ram.failed)
        plan.start = cycles_now()
        return plan

    async def close_frame(self, plan, status):
        """Model the block's choices, then check one frame; status is None for a frame followed at once."""
        spec, label, result = plan.spec, plan.label, plan.result
        packets = self.bs.packets[plan.first:plan.first + len(result.packets)]
        end = max([packet.last_cycle for packet in packets] + self.store.responses[plan.responses_before:] +
                  [plan.start])

        failed = self.store.ram.failed[plan.failed_before:]
        if spec.write_errors is not None:
            self.store.fail_bursts(())
            assert sorted(failed) == sorted(plan.planned) or result.aborted, \
                f"{label}: error responses to {[hex(address) for address in failed]}, planned " \
                f"{[hex(address) for address in plan.planned]}"
        rows_of = {}
        if plan.buffer is not None:
            columns, rows = spec.grid()
            for mb_y in range(rows):
                for mb_x in range(columns):
                    rows_of[spec.layout.luma_tile(plan.buffer, mb_x, mb_y)] = mb_y
                    rows_of[spec.layout.chroma_tile(plan.buffer, mb_x, mb_y)] = mb_y
        lost_rows = sorted({rows_of[address] for address in failed})
        if plan.parity:
            self.encoder = plan.before
            seen = [(packet.tuser, packet.data) for packet in packets]
            switch = default_switch(seen, label)
            try:
                result = self.link_model.encode(self, spec, parity_fail=plan.parity, default_from=switch,
                                                lost_rows=lost_rows)
            except ValueError as error:
                raise AssertionError(f"{label}: the block's slice headers {[data[7] for _, data in seen[1:]]} "
                                     f"do not fit the parity error: {error}") from error
            self.check_switch(result, switch, label)
            self.compare_deferred(plan.deferred, result, label)
        else:
            self.link.mark_rows(self.encoder, lost_rows)
        for name in regs.EVENT_NAMES:
            low, high = result.event_range(name)
            self.counts[name][0] += low
            self.counts[name][1] += high
        outcome = LinkOutcome(result, plan.first, plan.buffer, plan.start, end, lost_rows)

        if result.rejected:
            assert not packets, f"{label}: {len(packets)} packets from a rejected frame"
            assert len(self.store.bursts) == plan.bursts_before, f"{label}: a rejected frame wrote the reference"
            if self.written is not None:
                assert bool(status & STATUS_REF_BUF) == bool(self.written), f"{label}: REF_BUF changed on rejection"
            assert bool(status & STATUS_INTRA_REQ) == self.intra_pending, \
                f"{label}: STATUS.INTRA_REQ {int(bool(status & STATUS_INTRA_REQ))} after a rejected frame, " \
                f"expected {int(self.intra_pending)}"
            assert status == self.encoder.status(), \
                f"{label}: STATUS 0x{status:08x}, model 0x{self.encoder.status():08x}"
            return outcome

        self.map_start()
        self.map_pending.update(lost_rows)
        if result.aborted:
            self.check_aborted_frame(spec, outcome, status, plan.bursts_before, plan.responses_before, label)
            return outcome
        await self.check_link_frame(spec, outcome, packets, status, plan, label)
        return outcome

    @property
    def link(self):
        return self.link_model.link

    def plan_write_errors(self, spec, target, result, label):
        """Error responses of spec.write_errors for the frame's buffer, as {address: response}.

        Without spec.write_errors the frame store keeps the errors that the test set itself.
        """
        if spec.write_errors is None:
            return {}
        responses = {}
        for (mb_x, mb_y, plane), response in spec.write_errors.items():
            assert result.written[mb_y * result.columns + mb_x], \
                f"{label}: an error response planned for MB ({mb_x}, {mb_y}), which the model does not write"
            tile = spec.layout.luma_tile if plane == "luma" else spec.layout.chroma_tile
            responses[tile(target, mb_x, mb_y)] = response
        self.store.fail_bursts(responses)
        return responses

    def check_switch(self, result, switch, label):
        """A slice that starts well after the failing look-up must use the default set."""
        failures = [outcome.parity_at for outcome in result.slices if outcome.parity_at is not None]
        if not failures:
            return
        late = [outcome.index for outcome in result.slices if outcome.first >= failures[0] + SWITCH_WITHIN_MBS]
        if late:
            assert switch is not None and switch <= late[0], \
                f"{label}: slice {late[0]} starts {result.slices[late[0]].first - failures[0]} MBs after the " \
                f"failing look-up at MB {failures[0]} and still uses set {result.set_id} (first default slice " \
                f"{switch})"

    def compare_deferred(self, deferred, result, label):
        assert len(deferred) == len(result.packets)
        for index, (item, (tuser, data)) in enumerate(zip(deferred, result.packets)):
            assert item.packet is not None, f"{label}: packet {index} never arrived"
            if (item.packet.tuser, item.packet.data) != (tuser, bytes(data)):
                at = next((offset for offset, (a, b) in enumerate(zip(item.packet.data, data)) if a != b),
                          min(len(data), len(item.packet.data)))
                raise AssertionError(
                    f"{label}: packet {index} TUSER 0x{item.packet.tuser:08x} {len(item.packet.data)} bytes, "
                    f"model 0x{tuser:08x} {len(data)} bytes, first difference at byte {at}: seen "
                    f"{item.packet.data[at:at + 8].hex()} model {bytes(data)[at:at + 8].hex()}")
        self.scoreboard.settle(deferred)

    def check_aborted_frame(self, spec, outcome, status, bursts_before, responses_before, label):
        """A frame ended by a parity error in its header: no slice, the writes a prefix of the plan."""
        bursts = len(self.store.bursts) - bursts_before
        responses = len(self.store.responses) - responses_before
        assert bursts % 2 == 0 and responses == bursts, \
            f"{label}: {bursts} bursts and {responses} responses from the aborted frame"
        self.store.flush()
        assert status == self.encoder.status(), \
            f"{label}: STATUS 0x{status:08x}, model 0x{self.encoder.status():08x}"
        assert status & STATUS_INTRA_REQ, f"{label}: STATUS.INTRA_REQ clear after a header parity error"
        self.written = outcome.buffer
        self.written_layout = spec.layout
        self.last_size = (spec.width, spec.height)
        self.intra_pending = True
        self.logger.info(f"{label}: {bursts // 2} MBs written before the abort")

    def map_start(self):
        """The testbench's own reference map at an accepted link frame start, from the rows it saw lost."""
        self.map_valid = [row not in self.map_pending for row in range(MAP_ROWS)]
        self.map_pending = set()

    def check_regions(self, decoder, result, label):
        """No skip or inter MB of the block's packets predicts from a row that the testbench saw lost."""
        rows = result.rows
        for position, mb in enumerate(decoder.mbs):
            if mb is None or mb.mb_type not in (0, 1):
                continue
            mb_y, mb_x = divmod(position, result.columns)
            needed = [mb_y] if mb.mb_type == 0 else prediction_rows(mb_y, mb.mv[1], rows)
            invalid = [row for row in needed if not self.map_valid[row]]
            assert not invalid, f"{label}: {MB_TYPES[mb.mb_type]} MB ({mb_x}, {mb_y}) with vector {mb.mv} " \
                f"predicts from invalid rows {invalid}"
        per_slice = decoder.header.rows_per_slice
        for outcome in decoder.slices:
            if outcome.end != "whole":
                first = outcome.index * per_slice
                self.map_pending.update(range(first, min(first + per_slice, rows)))

    def first_mb_difference(self, seen, result):
        """The first MB whose decoded syntax differs between the block's packets and the model's decisions."""
        decoder = copy.deepcopy(self.link_model.decoder)
        try:
            decoder.decode_frame(seen, partial=True)
        except link_decoder.LinkError as error:
            return f"and the model decoder refuses the block's packets: {error}"
        for index, (mb, decision) in enumerate(zip(decoder.mbs, result.decisions)):
            mb_type = None if mb is None else mb.mb_type
            seen_modes = tuple(mb.modes) if mb_type == link.MB_INTRA else None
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

    async def finish_link(self, result, first, label, quiet=True):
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
        if not quiet:
            return
        if result.rejected:
            await ClockCycles(self.dut.clk, 50)
        else:
            await self.wait_quiet()

    async def check_link_frame(self, spec, outcome, packets, status, plan, label):
        result = outcome.result
        snapshot, scribble = plan.snapshot, plan.scribble
        columns, rows = spec.grid()
        seen = [(packet.tuser, packet.data) for packet in packets]
        check_link_packets(seen, result.frame_num, label)
        for tuser, data in seen[1:]:
            assert 8 * len(data) <= spec.budget, \
                f"{label}: slice {(tuser >> 20) & 0x1FF} has {8 * len(data)} bits, budget {spec.budget}"

        # reference writes
        bursts = (plan.bursts_after or len(self.store.bursts)) - plan.bursts_before
        responses = (plan.responses_after or len(self.store.responses)) - plan.responses_before
        written = sum(result.written)
        assert bursts == 2 * written, f"{label}: {bursts} bursts, expected {2 * written}"
        assert responses == bursts, f"{label}: frame closed with {responses} of {bursts} responses accepted"
        if status is not None:
            assert not self.store.pending(), f"{label}: {self.store.pending()} bursts never issued"
            assert bool(status & STATUS_REF_BUF) == bool(outcome.buffer), \
                f"{label}: STATUS.REF_BUF {int(bool(status & STATUS_REF_BUF))}, the frame wrote buffer " \
                f"{outcome.buffer}"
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
        decoder = self.link_model.decoder
        failures += slice_differences(result, decoder)
        counted = decodable_positions(result, decoder)
        difference = first_plane_difference(stored, decoded, counted)
        if difference is not None:
            failures.append(f"frame store against the model decoder: {difference}, "
                            f"{self.describe_mb(result, difference)}")
        difference = first_plane_difference(self.link_model.reconstruction(result), decoded, counted)
        if difference is not None:
            failures.append(f"model encoder against model decoder: {difference}")
        difference = first_plane_difference(stored, self.link_model.reconstruction(result), result.written)
        if difference is not None:
            failures.append(f"frame store against the model encoder: {difference}")
        untouched = [not flag for flag in result.written]
        difference = first_plane_difference(stored, scribble, untouched)
        if difference is not None:
            failures.append(f"a tile of a dropped MB was written: {difference}")
        assert not failures, f"{label}: " + "; ".join(failures)
        if snapshot is not None:
            difference = first_plane_difference(
                self.store.planes(self.written_layout, self.written, columns, rows), snapshot)
            assert difference is None, f"{label}: the reference buffer changed while the frame ran: {difference}"
        self.check_regions(decoder, result, label)

        # registers, unless the next frame has started
        if status is not None:
            fb_bound = await self.read_reg(regs.FB_BOUND)
            assert fb_bound == result.fb_bound, f"{label}: FB_BOUND {fb_bound}, model {result.fb_bound}"
            slice_bits = await self.read_reg(regs.SLICE_BITS)
            assert slice_bits == result.slice_bits[-1], \
                f"{label}: SLICE_BITS {slice_bits}, model {result.slice_bits[-1]} for the last slice"
        if result.slices[-1].kind != "parity":
            packed = int.from_bytes(seen[-1][1][-8:-4], "big")
            assert packed == -(-result.slice_bits[-1] // 8), \
                f"{label}: {packed} data bytes in the last slice, model SLICE_BITS {result.slice_bits[-1]}"

        decisions = self.link_model.decisions(result)
        assert len(decisions) == columns * rows, f"{label}: {len(decisions)} decisions for {columns * rows} MBs"
        intra_frame = self.intra_pending or (spec.width, spec.height) != self.last_size
        assert result.intra_frame == intra_frame, f"{label}: the model codes an intra frame: {result.intra_frame}"
        assert result.ref_buf == outcome.buffer, f"{label}: the model writes buffer {result.ref_buf}"
        if intra_frame:
            kinds = Counter(decision.kind for decision in decisions)
            assert not kinds["skip"] and not kinds["inter"], f"{label}: an intra frame has {dict(kinds)}"
        if status is not None:
            assert status == self.encoder.status(), \
                f"{label}: STATUS 0x{status:08x}, model 0x{self.encoder.status():08x}"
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

    def encode(self, test, spec, **options):
        return test.encoder.encode_frame(spec.desc(), copy.deepcopy(test.qt), spec.records, **options)

    def decode(self, packets):
        return self.decoder.decode_frame(packets, partial=True)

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

