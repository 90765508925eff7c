import math
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import xfm_ref
from jv_tb import record_metric, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
PIX_W = 8
COEF_W = 12
RCP_W = 21
DRAIN_CYCLES = 40


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack_signed(word, width, count):
    values = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


def pack_tag(tag):
    block, chroma, last_block = tag
    return (block << 2) | (chroma << 1) | last_block


def unpack_tag(word):
    return ((word >> 2) & 7, (word >> 1) & 1, word & 1)


class XfmBench:
    """Drives rows, models the reciprocal port of jv_regs and checks every output column."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.tables = [[1] * 64, [1] * 64]
        self.cycle = 0
        self.expected = deque()
        self.current = None
        self.columns = []
        self.next_u = None
        self.rcp_pending = None
        self.rcp_reads = 0
        self.latencies = set()
        self.blocks_checked = 0
        self.excluded = 0
        self.double_mismatches = []
        self.dc_checked = 0
        self.sent_rows = 0
        self.first_row_cycle = None
        self.last_row_cycle = None
        self.out_columns = 0
        self.first_out_cycle = None
        self.last_out_cycle = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        self.idle_inputs()
        await ClockCycles(dut.clk_i, 3)
        await self.reset_release()

    def idle_inputs(self):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_row_i.value = self.rng.getrandbits(8 * PIX_W)
        dut.in_tag_i.value = self.rng.getrandbits(5)
        dut.rcp_rd_data_i.value = self.rng.getrandbits(8 * RCP_W)

    async def reset_release(self):
        """Leave reset just after a rising edge, so the next step is the first cycle out of reset."""
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def set_tables(self, luma, chroma):
        assert not self.expected and self.current is None, "tables change only while idle"
        self.tables = [list(luma), list(chroma)]

    async def step(self, item=None, reset=False):
        dut = self.dut
        if item is None:
            dut.in_valid_i.value = 0
            dut.in_row_i.value = self.rng.getrandbits(8 * PIX_W)
            dut.in_tag_i.value = self.rng.getrandbits(5)
        else:
            block, tag, y = item
            dut.in_valid_i.value = 1
            dut.in_row_i.value = pack(block[y], PIX_W)
            dut.in_tag_i.value = pack_tag(tag)
        if self.rcp_pending is None:
            dut.rcp_rd_data_i.value = self.rng.getrandbits(8 * RCP_W)
        else:
            table, column = self.rcp_pending
            values = [xfm_ref.rcp(self.tables[table][8 * v + column]) for v in range(8)]
            dut.rcp_rd_data_i.value = pack(values, RCP_W)
        if reset:
            dut.rst_ni.value = 0

        await ReadOnly()
        if reset:
            assert not int(dut.out_valid_o.value), "out_valid_o high in reset"
            assert not int(dut.rcp_rd_en_o.value), "rcp_rd_en_o high in reset"
            self.rcp_pending = None
        else:
            self.sample_reciprocal_request()
            self.sample_output()
            if item is not None:
                self.accept_row(item)

        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def sample_reciprocal_request(self):
        dut = self.dut
        if int(dut.rcp_rd_en_o.value):
            self.rcp_pending = (int(dut.rcp_rd_table_o.value), int(dut.rcp_rd_col_o.value))
            self.rcp_reads += 1
        else:
            self.rcp_pending = None

    def accept_row(self, item):
        block, tag, y = item
        self.sent_rows += 1
        if self.first_row_cycle is None:
            self.first_row_cycle = self.cycle
        self.last_row_cycle = self.cycle
        if y == 7:
            table = self.tables[tag[1]]
            self.expected.append(
                {
                    "block": block,
                    "tag": tag,
                    "table": list(table),
                    "q": xfm_ref.reference(block, table),
                    "last_row": self.cycle,
                }
            )

    def sample_output(self):
        dut = self.dut
        valid = int(dut.out_valid_o.value)
        if self.next_u is not None and not valid:
            raise AssertionError(f"cycle {self.cycle}: columns stopped after u = {self.next_u - 1}")
        if not valid:
            return
        u = int(dut.out_u_o.value)
        tag = unpack_tag(int(dut.out_tag_o.value))
        column = unpack_signed(int(dut.out_col_o.value), COEF_W, 8)
        if self.next_u is None:
            assert u == 0, f"cycle {self.cycle}: block output starts at u = {u}"
            assert self.expected, f"cycle {self.cycle}: output column with no block sent"
            self.current = self.expected.popleft()
            self.current["first_out"] = self.cycle
            self.columns = []
        else:
            assert u == self.next_u, f"cycle {self.cycle}: column u = {u}, expected {self.next_u}"
        assert tag == self.current["tag"], f"cycle {self.cycle}: tag {tag}, expected {self.current['tag']}"
        self.columns.append(column)
        self.out_columns += 1
        if self.first_out_cycle is None:
            self.first_out_cycle = self.cycle
        self.last_out_cycle = self.cycle
        self.next_u = u + 1
        if u == 7:
            self.finish_block()
            self.next_u = None
            self.current = None

    def finish_block(self):
        expected = self.current
        got = [[self.columns[u][v] for u in range(8)] for v in range(8)]
        if got != expected["q"]:
            diffs = [
                (v, u, got[v][u], expected["q"][v][u])
                for v in range(8)
                for u in range(8)
                if got[v][u] != expected["q"][v][u]
            ]
            raise AssertionError(
                f"block {self.blocks_checked} {expected['tag']}: (v, u, got, expected) {diffs[:8]}"
            )
        self.latencies.add(expected["first_out"] - expected["last_row"])
        excluded, mismatches = xfm_ref.compare_double(expected["block"], expected["table"], got)
        self.excluded += excluded
        self.double_mismatches += mismatches
        if expected["table"][0] == 1:
            total = sum(sum(row) for row in expected["block"]) - 64 * 128
            assert got[0][0] == xfm_ref.round_half_away(total / 8), (
                f"DC {got[0][0]} for block sum {total}"
            )
            self.dc_checked += 1
        self.blocks_checked += 1

    async def drain(self):
        while self.expected or self.current is not None:
            await self.step()
        for _ in range(DRAIN_CYCLES):
            await self.step()

    async def send(self, blocks, gap_chance=0.0, max_gap=1):
        for block, tag in blocks:
            for y in range(8):
                while self.rng.random() < gap_chance:
                    for _ in range(self.rng.randint(1, max_gap)):
                        await self.step()
                await self.step((block, tag, y))

    def report(self, name):
        assert self.latencies, "no block came out"
        assert len(self.latencies) == 1, f"latency varies: {sorted(self.latencies)}"
        latency = next(iter(self.latencies))
        assert self.rcp_reads == 8 * self.blocks_checked, (
            f"{self.rcp_reads} reciprocal reads for {self.blocks_checked} blocks"
        )
        assert not self.double_mismatches, (
            f"{len(self.double_mismatches)} coefficients differ from the double-precision DCT "
            f"outside the 1/64 margin: {self.double_mismatches[:8]}"
        )
        cocotb.log.info(
            "%s: %d blocks bit-exact, latency %d cycles, %d DC checks, "
            "%d coefficients within 1/64 of a boundary excluded from the double check",
            name,
            self.blocks_checked,
            latency,
            self.dc_checked,
            self.excluded,
        )
        record_metric(f"xfm_{name}_blocks", self.blocks_checked, "blocks")
        record_metric(f"xfm_{name}_double_excluded", self.excluded, "coefficients")
        return latency


def random_tag(rng):
    return (rng.randrange(8), rng.randrange(2), rng.randrange(2))


def random_block(rng):
    return [[rng.randrange(256) for _ in range(8)] for _ in range(8)]


def smooth_block(rng):
    base = rng.uniform(0, 255)
    slope_x = rng.uniform(-30, 30)
    slope_y = rng.uniform(-30, 30)
    noise = rng.uniform(0, 6)
    block = []
    for y in range(8):
        row = []
        for x in range(8):
            value = base + slope_x * (x - 3.5) + slope_y * (y - 3.5) + rng.gauss(0, noise)
            row.append(min(255, max(0, int(round(value)))))
        block.append(row)
    return block


def extreme_blocks():
    blocks = [
        [[0] * 8 for _ in range(8)],
        [[255] * 8 for _ in range(8)],
        [[128] * 8 for _ in range(8)],
        [[127] * 8 for _ in range(8)],
        [[255 * ((x + y) & 1) for x in range(8)] for y in range(8)],
        [[255 * (1 - ((x + y) & 1)) for x in range(8)] for y in range(8)],
        [[255 * (y & 1) for x in range(8)] for y in range(8)],
        [[255 * (x & 1) for x in range(8)] for y in range(8)],
        [[255 * (((x >> 1) + (y >> 1)) & 1) for x in range(8)] for y in range(8)],
        [[(x * 255) // 7 for x in range(8)] for y in range(8)],
        [[(y * 255) // 7 for x in range(8)] for y in range(8)],
        [[255 - (x * 255) // 7 for x in range(8)] for y in range(8)],
        [[((x + y) * 255) // 14 for x in range(8)] for y in range(8)],
        [[x * 32 + y * 4 for x in range(8)] for y in range(8)],
        [[255 if (x, y) == (0, 0) else 0 for x in range(8)] for y in range(8)],
        [[0 if (x, y) == (7, 7) else 255 for x in range(8)] for y in range(8)],
    ]
    # the sign pattern of every basis function drives that coefficient to its extreme
    for v in range(8):
        for u in range(8):
            pattern = [
                [
                    255
                    if math.cos((2 * x + 1) * u * math.pi / 16) * math.cos((2 * y + 1) * v * math.pi / 16)
                    > 0
                    else 0
                    for x in range(8)
                ]
                for y in range(8)
            ]
            blocks.append(pattern)
            blocks.append([[255 - p for p in row] for row in pattern])
    return blocks


def table_sets(rng):
    ones = [1] * 64
    coarse = [255] * 64
    return [
        ("ones", ones, ones),
        ("coarse", coarse, coarse),
        ("ones_coarse", ones, coarse),
        ("random", [rng.randint(1, 255) for _ in range(64)], [rng.randint(1, 255) for _ in range(64)]),
        ("small", [rng.randint(1, 16) for _ in range(64)], [rng.randint(2, 16) for _ in range(64)]),
        ("dc_one", [1] + [rng.randint(1, 255) for _ in range(63)], [1] + [255] * 63),
    ]


async def start_bench(dut, cycles, salt):
    bench = XfmBench(dut, random.Random(SEED * 1000 + salt))
    await bench.start()
    start_watchdog(dut.clk_i, cycles)
    return bench


@cocotb.test()
async def xfm_random_back_to_back(dut):
    """Random blocks with no gap between rows or blocks, for every table set."""
    bench = await start_bench(dut, 40000, 1)
    rng = bench.rng
    in_rates = []
    out_rates = []
    for _, luma, chroma in table_sets(rng):
        bench.set_tables(luma, chroma)
        bench.first_row_cycle = None
        bench.first_out_cycle = None
        bench.out_columns = 0
        blocks = [(random_block(rng), random_tag(rng)) for _ in range(300)]
        await bench.send(blocks)
        await bench.drain()
        in_rates.append(8 * len(blocks) / (bench.last_row_cycle - bench.first_row_cycle + 1))
        out_rates.append(bench.out_columns / (bench.last_out_cycle - bench.first_out_cycle + 1))
    latency = bench.report("back_to_back")
    in_rate = min(in_rates)
    out_rate = min(out_rates)
    cocotb.log.info(
        "latency L = %d cycles, %.3f rows in and %.3f columns out per cycle",
        latency,
        in_rate,
        out_rate,
    )
    record_metric("xfm_latency", latency, "cycles")
    record_metric("xfm_row_rate", in_rate, "rows/cycle", 1.0, ">=")
    record_metric("xfm_column_rate", out_rate, "columns/cycle", 1.0, ">=")
    assert in_rate == 1.0 and out_rate == 1.0, f"rates {in_rate} in, {out_rate} out"


@cocotb.test()
async def xfm_extreme_blocks(dut):
    """Flat, checkerboard, ramp, impulse and basis-sign blocks with every table set."""
    bench = await start_bench(dut, 40000, 2)
    rng = bench.rng
    patterns = extreme_blocks()
    for _, luma, chroma in table_sets(rng):
        bench.set_tables(luma, chroma)
        blocks = [(block, (index & 7, chroma_bit, 0)) for index, block in enumerate(patterns)
                  for chroma_bit in (0, 1)]
        await bench.send(blocks)
        await bench.drain()
    bench.report("extreme")


@cocotb.test()
async def xfm_dc_exact(dut):
    """With unit DC entries, q(0) is the block sum over 8 rounded half away from zero."""
    bench = await start_bench(dut, 20000, 3)
    rng = bench.rng
    bench.set_tables([1] * 64, [1] + [rng.randint(1, 255) for _ in range(63)])
    blocks = []
    for _ in range(600):
        kind = rng.randrange(3)
        if kind == 0:
            block = random_block(rng)
        elif kind == 1:
            level = rng.randrange(256)
            block = [[level] * 8 for _ in range(8)]
        else:
            block = smooth_block(rng)
        blocks.append((block, random_tag(rng)))
    await bench.send(blocks)
    await bench.drain()
    bench.report("dc")
    assert bench.dc_checked == len(blocks), f"{bench.dc_checked} DC checks for {len(blocks)} blocks"


@cocotb.test()
async def xfm_double_precision(dut):
    """Natural-looking blocks at unit and small tables against the SciPy DCT."""
    bench = await start_bench(dut, 40000, 4)
    rng = bench.rng
    for luma, chroma in (([1] * 64, [1] * 64), ([rng.randint(1, 4) for _ in range(64)], [2] * 64)):
        bench.set_tables(luma, chroma)
        blocks = []
        for _ in range(800):
            block = smooth_block(rng) if rng.random() < 0.6 else random_block(rng)
            blocks.append((block, random_tag(rng)))
        await bench.send(blocks)
        await bench.drain()
    bench.report("double")
    cocotb.log.info("double-precision check: %d coefficients excluded of %d",
                    bench.excluded, 64 * bench.blocks_checked)


@cocotb.test()
async def xfm_random_gaps(dut):
    """Idle cycles inside and between blocks leave results and latency unchanged."""
    bench = await start_bench(dut, 60000, 5)
    rng = bench.rng
    for chance, longest in ((0.1, 1), (0.3, 3), (0.05, 20)):
        _, luma, chroma = table_sets(rng)[3]
        bench.set_tables(luma, chroma)
        blocks = [(random_block(rng), random_tag(rng)) for _ in range(300)]
        await bench.send(blocks, gap_chance=chance, max_gap=longest)
        await bench.drain()
    bench.report("gaps")


@cocotb.test()
async def xfm_reset_mid_block(dut):
    """A reset in the middle of a block drops the blocks in flight, and clean blocks follow."""
    bench = await start_bench(dut, 40000, 6)
    rng = bench.rng
    _, luma, chroma = table_sets(rng)[3]
    bench.set_tables(luma, chroma)
    for trial in range(24):
        blocks = [(random_block(rng), random_tag(rng)) for _ in range(rng.randint(1, 4))]
        await bench.send(blocks, gap_chance=0.1 if trial & 1 else 0.0)
        # part of one more block, then reset while earlier blocks are still in the pipeline
        partial = random_block(rng)
        tag = random_tag(rng)
        for y in range(rng.randint(1, 7)):
            await bench.step((partial, tag, y))
        for _ in range(rng.randint(0, 12)):
            await bench.step()
        # reads made for the dropped blocks are not counted against the clean ones
        bench.expected.clear()
        bench.current = None
        bench.next_u = None
        bench.rcp_reads = 8 * bench.blocks_checked
        for _ in range(rng.randint(1, 3)):
            await bench.step(reset=True)
        bench.dut.rst_ni.value = 1
        # the first row of a clean block enters in the first cycle after reset
        clean = [(random_block(rng), random_tag(rng)) for _ in range(rng.randint(1, 3))]
        await bench.send(clean)
        await bench.drain()
    bench.report("reset")
