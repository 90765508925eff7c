"""pyuvm environment and base test for the jv_venc top level."""

import copy
import os
import random
import sys
import zlib
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import uvm_env, uvm_test

from venc_agents import (
    CLOCK_NS,
    ApbAgent,
    AxiWriteResponder,
    BitstreamAgent,
    LossAgent,
    RecordAgent,
    cycles_now,
)
from venc_scoreboard import Scoreboard

MODEL_DIR = Path(__file__).resolve().parents[1] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from jv_model import regs  # noqa: E402
from jv_model.encoder import Encoder  # noqa: E402
from jv_model.records import beat_stream, frame_records, make_frame_planes, mcu_grid  # noqa: E402

from jv_tb import record_metric, start_watchdog  # noqa: E402

CHROMA_NAMES = {0: "gray", 1: "420", 2: "422", 3: "444"}
EVENT_NAMES = regs.EVENT_NAMES
EVENT_BIT = regs.EVENT_BIT

# example tables of T.81 Annex K (K.1 luma, K.2 chroma), natural order
ANNEX_K_LUMA = [
    16, 11, 10, 16, 24, 40, 51, 61, 12, 12, 14, 19, 26, 58, 60, 55,
    14, 13, 16, 24, 40, 57, 69, 56, 14, 17, 22, 29, 51, 87, 80, 62,
    18, 22, 37, 56, 68, 109, 103, 77, 24, 35, 55, 64, 81, 104, 113, 92,
    49, 64, 78, 87, 103, 121, 120, 101, 72, 92, 95, 98, 112, 100, 103, 99,
]
ANNEX_K_CHROMA = [
    17, 18, 24, 47, 99, 99, 99, 99, 18, 21, 26, 66, 99, 99, 99, 99,
    24, 26, 56, 99, 99, 99, 99, 99, 47, 66, 99, 99, 99, 99, 99, 99,
    99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99,
    99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99, 99,
]


def scaled_table(base, quality):
    """IJG-style quality scaling, only to get a range of table contents."""
    scale = 5000 // quality if quality < 50 else 200 - 2 * quality
    return [min(255, max(1, (entry * scale + 50) // 100)) for entry in base]


def annex_k_banks(quality=None):
    """QT bank 0 at the Annex K tables, bank 1 at the same tables or scaled to quality."""
    second = [ANNEX_K_LUMA, ANNEX_K_CHROMA]
    if quality is not None:
        second = [scaled_table(ANNEX_K_LUMA, quality), scaled_table(ANNEX_K_CHROMA, quality)]
    return [[ANNEX_K_LUMA, ANNEX_K_CHROMA], second]


def test_seed(name):
    return int(os.environ.get("JV_SEED", "1")) * 1_000_003 + zlib.crc32(name.encode())


class FrameSpec:
    """One frame: the register values it is coded with, its planes and its records."""

    def __init__(self, width, height, chroma, rows_per_slice=1, budget=0xFFFFFFFF,
                 adapt=0, qbank=0, content="random", rng=None, records=None, planes=None, qtables=None):
        self.width = width
        self.height = height
        self.chroma = chroma
        self.rows_per_slice = rows_per_slice
        self.budget = budget
        self.adapt = adapt
        self.qbank = qbank
        self.content = content
        self.planes = planes
        if self.planes is None and rng is not None:
            self.planes = make_frame_planes(width, height, chroma, rng, content, qtables)
        self.records = records
        if self.records is None and self.planes is not None:
            self.records = frame_records(self.planes, chroma, width, height)

    def desc(self):
        return {
            "mode": 0,
            "chroma": self.chroma,
            "adapt": self.adapt,
            "qbank": self.qbank,
            "width": self.width,
            "height": self.height,
            "rows_per_slice": self.rows_per_slice,
            "budget": self.budget,
        }

    def mcu_grid(self):
        return mcu_grid(self.width, self.height, self.chroma)

    def slices(self):
        """MCU count of each slice."""
        columns, rows = self.mcu_grid()
        return [columns * min(self.rows_per_slice, rows - top) for top in range(0, rows, self.rows_per_slice)]

    def label(self):
        return f"{CHROMA_NAMES[self.chroma]} {self.width}x{self.height} rows/slice {self.rows_per_slice}"


def jpeg_of(packets):
    return b"".join(data for _, data in packets)


class VencEnv(uvm_env):
    axi_agent = AxiWriteResponder

    def build_phase(self):
        self.apb = ApbAgent("apb", self)
        self.rec = RecordAgent("rec", self)
        self.bs = BitstreamAgent("bs", self)
        self.loss = LossAgent("loss", self)
        self.axi = self.axi_agent("axi", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.bs.ap.connect(self.scoreboard.analysis_export)


class VencTest(uvm_test):
    """Clock, reset, watchdog, register and model helpers shared by every top-level test."""

    watchdog_cycles = 200_000
    env_class = VencEnv

    def build_phase(self):
        self.env = self.env_class("env", self)
        self.dut = cocotb.top
        seed = test_seed(type(self).__name__)
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.build_dir = Path.cwd()

    def end_of_elaboration_phase(self):
        self.apb = self.env.apb
        self.rec = self.env.rec
        self.bs = self.env.bs
        self.loss = self.env.loss
        self.axi = self.env.axi
        self.scoreboard = self.env.scoreboard

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.watchdog = start_watchdog(self.dut.clk, self.watchdog_cycles)
        self.fresh_model()
        await self.reset()
        await self.body()
        self.watchdog.cancel()
        self.drop_objection()

    def check_phase(self):
        assert not self.bs.violations, f"bitstream rule violations: {self.bs.violations[:3]}"
        assert not self.axi.violations, f"reference write master not idle: {self.axi.violations[:3]}"

    async def body(self):
        raise NotImplementedError

    def fresh_model(self):
        """The model's view after reset: default tables, frame 0, both QT banks at 1."""
        self.encoder = Encoder()
        self.qt = [[[1] * 64, [1] * 64], [[1] * 64, [1] * 64]]
        self.counts = {name: [0, 0] for name in EVENT_NAMES}

    # reset and handshakes

    async def reset(self, cycles=5, wait_init=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.bs_tready.value = 0
        self.apb.restart()
        self.rec.clear()
        self.loss.clear()
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_release = cycles_now()
        if wait_init:
            # the first completion's STATUS is checked by ResetFirstAccess
            await self.apb.read(regs.STATUS)
            status = await self.apb.read(regs.STATUS)
            assert status & regs.STATUS_INIT_DONE, f"STATUS.INIT_DONE low after reset: 0x{status:08x}"

    # registers

    async def write_reg(self, addr, value, **kwargs):
        return await self.apb.write(addr, value, **kwargs)

    async def read_reg(self, addr, **kwargs):
        return await self.apb.read(addr, **kwargs)

    async def program_qt(self, banks):
        """Write both QT banks, only the entries that change."""
        for bank in range(2):
            for table in range(2):
                for k in range(64):
                    value = banks[bank][table][k]
                    if self.qt[bank][table][k] != value:
                        await self.apb.write(regs.qt_addr(bank, table, k), value)
                        self.qt[bank][table][k] = value

    async def start_jpeg(self, banks):
        """Every event as an interrupt, both QT banks written, random output backpressure."""
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt(banks)
        self.bs.set_backpressure("random")

    async def program_frame(self, spec):
        ctrl = getattr(spec, "mode", 0) | (spec.chroma << 1) | (spec.adapt << 3) | (spec.qbank << 4)
        await self.apb.write(regs.CTRL, ctrl)
        await self.apb.write(regs.SIZE, spec.width | (spec.height << 16))
        await self.apb.write(regs.SLICE, spec.rows_per_slice)
        await self.apb.write(regs.BUDGET, spec.budget)

    async def status(self):
        return await self.apb.read(regs.STATUS)

    async def first_irq(self, limit):
        """The cycle of the first edge within limit at which irq_o is high, or None."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.dut.irq.value == 1:
                return cycles_now()
        return None

    async def wait_quiet(self, limit=200_000):
        """Poll STATUS until no frame is open and no build runs."""
        start = cycles_now()
        while True:
            value = await self.status()
            if not value & 0x6:
                return value
            assert cycles_now() - start < limit, f"STATUS stays busy: 0x{value:08x}"
            await ClockCycles(self.dut.clk, 50)

    # model

    def predict(self, spec, **kwargs):
        result = self.encoder.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records, **kwargs)
        for name in EVENT_NAMES:
            low, high = result.event_range(name)
            self.counts[name][0] += low
            self.counts[name][1] += high
        return result

    def dry_run(self, spec, **kwargs):
        """Model result without advancing the model's state."""
        encoder = copy.deepcopy(self.encoder)
        return encoder.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records, **kwargs)

    # frames

    async def run_frame(self, spec, label=None, wait=True, **model_kwargs):
        """Program, predict, send and (with wait) receive one frame; returns (result, packets)."""
        await self.program_frame(spec)
        result = self.predict(spec, **model_kwargs)
        label = label or spec.label()
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, label)
        self.rec.send_beats(beat_stream(spec.records))
        if wait:
            await self.finish_frame(result, first)
        return result, first

    async def finish_frame(self, result, first):
        await self.rec.idle()
        await self.bs.wait_packets(first + len(result.packets))
        if result.rejected:
            # a rejected frame may stay open until the next start-of-frame record, so only the intake is awaited
            await ClockCycles(self.dut.clk, 50)
        else:
            await self.wait_quiet()
        return self.bs.packets[first:first + len(result.packets)]

    async def run_stream(self, specs, model_kwargs=None):
        """Frames whose records follow each other without waiting; returns (results, first packet indices).

        A frame's registers are written once the previous frame's header packet has arrived, which is
        after that frame started and long before the next can start. Frames must not be rejected.
        """
        model_kwargs = model_kwargs or [{} for _ in specs]
        results, firsts = [], []
        expected = len(self.bs.packets)
        for spec, kwargs in zip(specs, model_kwargs):
            result = self.predict(spec, **kwargs)
            assert not result.rejected, f"{spec.label()} is rejected by the model"
            results.append(result)
            firsts.append(expected)
            expected += len(result.packets)
            self.scoreboard.expect(result.packets, spec.label())
        await self.program_frame(specs[0])
        for spec in specs:
            self.rec.send_beats(beat_stream(spec.records))
        for index in range(1, len(specs)):
            await self.bs.wait_packets(firsts[index - 1] + 1)
            await self.program_frame(specs[index])
        await self.rec.idle()
        await self.bs.wait_packets(expected)
        await self.wait_quiet()
        return results, firsts

    def packets_of(self, first, count):
        return [(packet.tuser, packet.data) for packet in self.bs.packets[first:first + count]]

    async def check_events(self, extra=None, clear=True):
        """EVENT and CNT_* against the model's events since the last check; irq_o against EVENT and IRQ_EN.

        Where the model gives a range for a count (an aborted frame), the counter must lie in it.
        """
        for name, count in (extra or {}).items():
            self.counts[name][0] += count
            self.counts[name][1] += count
        event = await self.apb.read(regs.EVENT)
        for name in EVENT_NAMES:
            low, high = self.counts[name]
            bit = event >> EVENT_BIT[name] & 1
            assert bit or not low, f"EVENT.{name} clear, the model raised it {low} times (EVENT 0x{event:03x})"
            assert not bit or high, f"EVENT.{name} set, the model never raised it (EVENT 0x{event:03x})"
            counter = await self.apb.read(regs.cnt_addr(name))
            assert low <= counter <= high, f"CNT_{name} {counter}, model {low}" + (f" to {high}" if high != low else "")
        irq_en = await self.apb.read(regs.IRQ_EN)
        await ClockCycles(self.dut.clk, 3)
        irq = int(self.dut.irq.value)
        assert irq == int(bool(event & irq_en)), f"irq_o {irq} with EVENT 0x{event:03x} IRQ_EN 0x{irq_en:03x}"
        if clear:
            await self.apb.write(regs.EVENT, event)
            for name in EVENT_NAMES:
                await self.apb.write(regs.cnt_addr(name), 0)
            self.counts = {name: [0, 0] for name in EVENT_NAMES}
            if event & irq_en:
                await ClockCycles(self.dut.clk, 3)
                assert int(self.dut.irq.value) == 0, "irq_o stays high after EVENT was cleared"
        return event

    @staticmethod
    def describe_events(bits):
        return " ".join(name for name in EVENT_NAMES if bits >> EVENT_BIT[name] & 1) or "none"

    def metric(self, name, value, unit="", target=None, compare=">="):
        return record_metric(name, value, unit, target, compare)


def block_positions(chroma, mcu_x, mcu_y):
    """(component, block row, block column) of each block of an MCU in coding order."""
    if chroma == 0:
        return [("Y", mcu_y, mcu_x)]
    if chroma == 1:
        luma = [("Y", 2 * mcu_y + dy, 2 * mcu_x + dx) for dy in (0, 1) for dx in (0, 1)]
    elif chroma == 2:
        luma = [("Y", mcu_y, 2 * mcu_x), ("Y", mcu_y, 2 * mcu_x + 1)]
    else:
        luma = [("Y", mcu_y, mcu_x)]
    return luma + [("Cb", mcu_y, mcu_x), ("Cr", mcu_y, mcu_x)]


def compare_coefficients(name, seen, expected):
    """seen and expected map component -> [by][bx][64]; seen may be cropped to the picture."""
    assert sorted(seen) == sorted(expected), f"{name}: components {sorted(seen)}, expected {sorted(expected)}"
    for component in expected:
        got = np.asarray(seen[component])
        want = np.asarray(expected[component])
        rows, cols = min(got.shape[0], want.shape[0]), min(got.shape[1], want.shape[1])
        assert rows and cols, f"{name}: component {component} is empty"
        difference = np.argwhere(got[:rows, :cols] != want[:rows, :cols])
        if len(difference):
            row, col, k = difference[0]
            raise AssertionError(
                f"{name}: component {component} block ({row}, {col}) coefficient {k}: "
                f"{got[row, col, k]}, expected {want[row, col, k]} ({len(difference)} differ)")
    return True
