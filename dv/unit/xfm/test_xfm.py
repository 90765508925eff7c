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
RESID_W = 9
COEF_W = 12
RCP_W = 21
Q_W = 8
INV_W = 17
TAG_W = 8
DRAIN_CYCLES = 40
CAND_JPEG = 0
CAND_INTER = 1
CAND_INTRA = 2
CAND_FALLBACK = 3
# first inverse row after the block's last quantized column, from the unit interfaces
INVERSE_LATENCY_LIMIT = 16
# r against the double-precision inverse DCT of G: 1/2 for the final rounding, 0.03 for the
# rounding of H and 0.2 for the rounding of K with |G| at most 2,295 in all 64 coefficients
INVERSE_ERROR_LIMIT = 0.75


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


# jv_xfm_tag_t from its most significant field: block[7:5], chroma, last_block, inverse, cand[1:0]
def pack_tag(tag):
    block, chroma, last_block, inverse, cand = tag
    return (block << 5) | (chroma << 4) | (last_block << 3) | (inverse << 2) | cand


def unpack_tag(word):
    return ((word >> 5) & 7, (word >> 4) & 1, (word >> 3) & 1, (word >> 2) & 1, word & 3)


class XfmBench:
    """Drives rows, models the reciprocal and entry ports of jv_regs and checks every output."""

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
        self.qcol_pending = None
        self.qcol_reads = 0
        self.inverse_expected = deque()
        self.inverse_current = None
        self.inverse_rows = []
        self.next_y = None
        self.inverse_latencies = set()
        self.inverse_checked = 0
        self.flat_checked = 0
        self.inverse_error = 0.0
        self.largest = {}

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
        dut.in_row_i.value = self.rng.getrandbits(8 * RESID_W)
        dut.in_tag_i.value = self.rng.getrandbits(TAG_W)
        dut.rcp_rd_data_i.value = self.rng.getrandbits(8 * RCP_W)
        dut.qcol_rd_data_i.value = self.rng.getrandbits(8 * Q_W)

    async def reset_release(self):
        """Leave reset just after a rising edge, so the next step is the first cycle out of reset."""
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def busy(self):
        return bool(self.expected or self.current is not None or self.inverse_expected
                    or self.inverse_current is not None)

    def set_tables(self, luma, chroma):
        assert not self.busy(), "tables change only while idle"
        self.tables = [list(luma), list(chroma)]

    async def step(self, item=None, reset=False):
        dut = self.dut
        if item is None:
            dut.in_valid_i.value = 0
            dut.in_row_i.value = self.rng.getrandbits(8 * RESID_W)
            dut.in_tag_i.value = self.rng.getrandbits(TAG_W)
        else:
            block, tag, y = item
            dut.in_valid_i.value = 1
            dut.in_row_i.value = pack(block[y], RESID_W)
            dut.in_tag_i.value = pack_tag(tag)
        if self.rcp_pending is None:
            dut.rcp_rd_data_i.value = self.rng.getrandbits(8 * RCP_W)
        else:
            table, column = self.rcp_pending
            values = [xfm_ref.rcp(self.tables[table][8 * v + column]) for v in range(8)]
            dut.rcp_rd_data_i.value = pack(values, RCP_W)
        if self.qcol_pending is None:
            dut.qcol_rd_data_i.value = self.rng.getrandbits(8 * Q_W)
        else:
            table, column = self.qcol_pending
            dut.qcol_rd_data_i.value = pack([self.tables[table][8 * v + column] for v in range(8)], Q_W)
        if reset:
            dut.rst_ni.value = 0

        await ReadOnly()
        if reset:
            assert not int(dut.out_valid_o.value), "out_valid_o high in reset"
            assert not int(dut.rcp_rd_en_o.value), "rcp_rd_en_o high in reset"
            assert not int(dut.inv_valid_o.value), "inv_valid_o high in reset"
            assert not int(dut.qcol_rd_en_o.value), "qcol_rd_en_o high in reset"
            self.rcp_pending = None
            self.qcol_pending = None
        else:
            self.sample_reciprocal_request()
            self.sample_entry_request()
            self.sample_output()
            self.sample_inverse()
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

    def sample_entry_request(self):
        dut = self.dut
        if int(dut.qcol_rd_en_o.value):
            self.qcol_pending = (int(dut.qcol_rd_table_o.value), int(dut.qcol_rd_col_o.value))
            self.qcol_reads += 1
        else:
            self.qcol_pending = None

    def accept_row(self, item):
        block, tag, y = item
        self.sent_rows += 1
        if self.first_row_cycle is None:
            self.first_row_cycle = self.cycle
        self.last_row_cycle = self.cycle
        if y != 7:
            return
        table = list(self.tables[tag[1]])
        entry = {
            "block": block,
            "tag": tag,
            "table": table,
            "q": xfm_ref.forward(block, table),
            "last_row": self.cycle,
            "inverse": None,
        }
        self.expected.append(entry)
        if tag[3]:
            stages = xfm_ref.inverse(block, table)
            assert stages["q"] == entry["q"], "reference paths disagree"
            overflow = xfm_ref.check_widths(stages)
            assert not overflow, f"reference values outside the specified widths: {overflow}"
            for name in xfm_ref.WIDTHS:
                self.largest[name] = max(self.largest.get(name, 0), xfm_ref.largest(stages[name]))
            inverse = {"tag": tag, "G": stages["G"], "r": stages["r"], "last_column": None}
            entry["inverse"] = inverse
            self.inverse_expected.append(inverse)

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
            total = sum(sum(row) for row in expected["block"])
            assert got[0][0] == xfm_ref.round_half_away(total / 8), (
                f"DC {got[0][0]} for block sum {total}"
            )
            self.dc_checked += 1
        if expected["inverse"] is not None:
            expected["inverse"]["last_column"] = self.cycle
        self.blocks_checked += 1

    def sample_inverse(self):
        dut = self.dut
        valid = int(dut.inv_valid_o.value)
        if self.next_y is not None and not valid:
            raise AssertionError(f"cycle {self.cycle}: inverse rows stopped after y = {self.next_y - 1}")
        if not valid:
            return
        y = int(dut.inv_y_o.value)
        tag = unpack_tag(int(dut.inv_tag_o.value))
        row = unpack_signed(int(dut.inv_row_o.value), INV_W, 8)
        if self.next_y is None:
            assert y == 0, f"cycle {self.cycle}: inverse block starts at y = {y}"
            assert self.inverse_expected, f"cycle {self.cycle}: inverse row with no inverse block sent"
            self.inverse_current = self.inverse_expected.popleft()
            last_column = self.inverse_current["last_column"]
            assert last_column is not None, (
                f"cycle {self.cycle}: inverse row before the block's last quantized column"
            )
            self.inverse_latencies.add(self.cycle - last_column)
            self.inverse_rows = []
        else:
            assert y == self.next_y, f"cycle {self.cycle}: inverse row y = {y}, expected {self.next_y}"
        assert tag == self.inverse_current["tag"], (
            f"cycle {self.cycle}: inverse tag {tag}, expected {self.inverse_current['tag']}"
        )
        self.inverse_rows.append(row)
        self.next_y = y + 1
        if y == 7:
            self.finish_inverse()
            self.next_y = None
            self.inverse_current = None

    def finish_inverse(self):
        expected = self.inverse_current
        got = self.inverse_rows
        if got != expected["r"]:
            diffs = [
                (y, x, got[y][x], expected["r"][y][x])
                for y in range(8)
                for x in range(8)
                if got[y][x] != expected["r"][y][x]
            ]
            raise AssertionError(
                f"inverse block {self.inverse_checked} {expected['tag']}: (y, x, got, expected) {diffs[:8]}"
            )
        coefs = expected["G"]
        if all(coefs[v][u] == 0 for v in range(8) for u in range(8) if (v, u) != (0, 0)):
            flat = (coefs[0][0] + 4) >> 3
            assert all(value == flat for row in got for value in row), (
                f"DC-only block G(0) = {coefs[0][0]} gives {got}, expected {flat} everywhere"
            )
            self.flat_checked += 1
        error = xfm_ref.inverse_error(coefs, got)
        assert error <= INVERSE_ERROR_LIMIT, f"r is {error:.3f} from the double-precision inverse"
        self.inverse_error = max(self.inverse_error, error)
        self.inverse_checked += 1

    async def drain(self):
        while self.busy():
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
        assert self.qcol_reads == 8 * self.inverse_checked, (
            f"{self.qcol_reads} entry reads for {self.inverse_checked} inverse blocks"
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

    def report_inverse(self, name):
        assert self.inverse_checked, "no inverse block came out"
        assert len(self.inverse_latencies) == 1, f"inverse latency varies: {sorted(self.inverse_latencies)}"
        latency = next(iter(self.inverse_latencies))
        assert latency <= INVERSE_LATENCY_LIMIT, (
            f"first inverse row {latency} cycles after the last quantized column"
        )
        cocotb.log.info(
            "%s: %d inverse blocks bit-exact, latency %d cycles, %d DC-only blocks flat, "
            "largest distance from the double-precision inverse %.3f, largest magnitudes %s",
            name,
            self.inverse_checked,
            latency,
            self.flat_checked,
            self.inverse_error,
            self.largest,
        )
        record_metric(f"xfm_{name}_inverse_blocks", self.inverse_checked, "blocks")
        return latency


def jpeg_tag(rng):
    return (rng.randrange(8), rng.randrange(2), rng.randrange(2), 0, CAND_JPEG)


def inverse_tag(rng):
    cand = rng.choice((CAND_INTER, CAND_INTRA, CAND_FALLBACK))
    return (rng.randrange(6), rng.randrange(2), rng.randrange(2), 1, cand)


def random_block(rng):
    return [[rng.randrange(256) for _ in range(8)] for _ in range(8)]


def jpeg_block(block):
    return xfm_ref.level_shift(block)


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


def random_residual(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return [[rng.randint(-255, 255) for _ in range(8)] for _ in range(8)]
    if kind == 1:
        spread = rng.choice((2, 8, 30))
        return [[max(-255, min(255, int(round(rng.gauss(0, spread))))) for _ in range(8)] for _ in range(8)]
    if kind == 2:
        source = smooth_block(rng)
        prediction = smooth_block(rng)
        return [[source[y][x] - prediction[y][x] for x in range(8)] for y in range(8)]
    level = rng.randint(-255, 255)
    return [[level] * 8 for _ in range(8)]


def sign_pattern(u, v, high, low):
    def basis(x, y):
        return math.cos((2 * x + 1) * u * math.pi / 16) * math.cos((2 * y + 1) * v * math.pi / 16)

    return [[high if basis(x, y) > 0 else low for x in range(8)] for y in range(8)]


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
            blocks.append(sign_pattern(u, v, 255, 0))
            blocks.append(sign_pattern(u, v, 0, 255))
    return blocks


def extreme_residuals():
    """Full-scale residual patterns: flat, checkerboards, stripes, impulses and basis signs at +-255."""
    blocks = []
    for level in (255, -255, 1, -1, 0, 4, -4, 100, -100):
        blocks.append([[level] * 8 for _ in range(8)])
    for high, low in ((255, -255), (-255, 255)):
        blocks.append([[high if (x + y) & 1 else low for x in range(8)] for y in range(8)])
        blocks.append([[high if ((x >> 1) + (y >> 1)) & 1 else low for x in range(8)] for y in range(8)])
        blocks.append([[high if y & 1 else low for x in range(8)] for y in range(8)])
        blocks.append([[high if x & 1 else low for x in range(8)] for y in range(8)])
        blocks.append([[high if (x, y) == (0, 0) else 0 for x in range(8)] for y in range(8)])
        blocks.append([[high if (x, y) == (7, 7) else low for x in range(8)] for y in range(8)])
        blocks.append([[high if x < 4 else low for x in range(8)] for y in range(8)])
        for v in range(8):
            for u in range(8):
                blocks.append(sign_pattern(u, v, high, low))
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


def link_table_sets(rng):
    """Tables 0 and 1 with every entry from 2 to 255, as a link frame requires."""
    return [
        ("twos", [2] * 64, [2] * 64),
        ("twos_coarse", [2] * 64, [255] * 64),
        ("coarse_twos", [255] * 64, [2] * 64),
        ("random", [rng.randint(2, 255) for _ in range(64)], [rng.randint(2, 255) for _ in range(64)]),
        ("small", [rng.randint(2, 8) for _ in range(64)], [rng.randint(2, 12) for _ in range(64)]),
        ("ramp", [2 + 4 * k for k in range(64)], [255 - 3 * k for k in range(64)]),
        ("dc_two", [2] + [rng.randint(2, 255) for _ in range(63)], [2] + [255] * 63),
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
        blocks = [(jpeg_block(random_block(rng)), jpeg_tag(rng)) for _ in range(300)]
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
    assert latency == 12, f"column 0 {latency} cycles after the last row"
    assert bench.inverse_checked == 0, "inverse rows for blocks without the inverse flag"


@cocotb.test()
async def xfm_extreme_blocks(dut):
    """Flat, checkerboard, ramp, impulse and basis-sign blocks with every table set."""
    bench = await start_bench(dut, 40000, 2)
    rng = bench.rng
    patterns = extreme_blocks()
    for _, luma, chroma in table_sets(rng):
        bench.set_tables(luma, chroma)
        blocks = [(jpeg_block(block), (index & 7, chroma_bit, 0, 0, CAND_JPEG))
                  for index, block in enumerate(patterns) for chroma_bit in (0, 1)]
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
        kind = rng.randrange(4)
        if kind == 0:
            block = jpeg_block(random_block(rng))
        elif kind == 1:
            level = rng.randrange(256)
            block = jpeg_block([[level] * 8 for _ in range(8)])
        elif kind == 2:
            block = jpeg_block(smooth_block(rng))
        else:
            block = random_residual(rng)
        blocks.append((block, jpeg_tag(rng)))
    await bench.send(blocks)
    await bench.drain()
    bench.report("dc")
    assert bench.dc_checked == len(blocks), f"{bench.dc_checked} DC checks for {len(blocks)} blocks"


@cocotb.test()
async def xfm_double_precision(dut):
    """Natural-looking blocks and residuals at unit and small tables against the SciPy DCT."""
    bench = await start_bench(dut, 40000, 4)
    rng = bench.rng
    for luma, chroma in (([1] * 64, [1] * 64), ([rng.randint(1, 4) for _ in range(64)], [2] * 64)):
        bench.set_tables(luma, chroma)
        blocks = []
        for _ in range(800):
            choice = rng.random()
            if choice < 0.45:
                block = jpeg_block(smooth_block(rng))
            elif choice < 0.75:
                block = jpeg_block(random_block(rng))
            else:
                block = random_residual(rng)
            blocks.append((block, jpeg_tag(rng)))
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
        blocks = [(jpeg_block(random_block(rng)), jpeg_tag(rng)) for _ in range(300)]
        await bench.send(blocks, gap_chance=chance, max_gap=longest)
        await bench.drain()
    bench.report("gaps")


@cocotb.test()
async def xfm_reset_mid_block(dut):
    """A reset in the middle of a block drops the blocks in flight, and clean blocks follow."""
    bench = await start_bench(dut, 50000, 6)
    rng = bench.rng
    _, luma, chroma = link_table_sets(rng)[3]
    bench.set_tables(luma, chroma)

    def mixed():
        if rng.random() < 0.5:
            return (random_residual(rng), inverse_tag(rng))
        return (jpeg_block(random_block(rng)), jpeg_tag(rng))

    for trial in range(24):
        blocks = [mixed() for _ in range(rng.randint(1, 4))]
        await bench.send(blocks, gap_chance=0.1 if trial & 1 else 0.0)
        # part of one more block, then reset while earlier blocks are still in the pipeline
        partial, tag = mixed()
        for y in range(rng.randint(1, 7)):
            await bench.step((partial, tag, y))
        for _ in range(rng.randint(0, 24)):
            await bench.step()
        # reads made for the dropped blocks are not counted against the clean ones
        bench.expected.clear()
        bench.current = None
        bench.next_u = None
        bench.rcp_reads = 8 * bench.blocks_checked
        bench.inverse_expected.clear()
        bench.inverse_current = None
        bench.next_y = None
        bench.qcol_reads = 8 * bench.inverse_checked
        for _ in range(rng.randint(1, 3)):
            await bench.step(reset=True)
        bench.dut.rst_ni.value = 1
        # the first row of a clean block enters in the first cycle after reset
        clean = [mixed() for _ in range(rng.randint(1, 3))]
        await bench.send(clean)
        await bench.drain()
    bench.report("reset")
    bench.report_inverse("reset")


@cocotb.test()
async def xfm_inverse_random(dut):
    """Random residual blocks with the inverse flag, back to back, for every link table set."""
    bench = await start_bench(dut, 60000, 7)
    rng = bench.rng
    rates = []
    for _, luma, chroma in link_table_sets(rng):
        bench.set_tables(luma, chroma)
        blocks = [(random_residual(rng), inverse_tag(rng)) for _ in range(200)]
        first_cycle = bench.cycle
        await bench.send(blocks)
        sent_cycles = bench.cycle - first_cycle
        await bench.drain()
        rates.append(8 * len(blocks) / sent_cycles)
    bench.report("inverse_random")
    latency = bench.report_inverse("inverse_random")
    record_metric("xfm_inverse_latency", latency, "cycles", INVERSE_LATENCY_LIMIT, "<=")
    assert min(rates) == 1.0, f"rows accepted at {min(rates)} per cycle"
    assert bench.inverse_checked == bench.blocks_checked, (
        f"{bench.inverse_checked} inverse blocks of {bench.blocks_checked}"
    )


@cocotb.test()
async def xfm_inverse_extreme(dut):
    """Full-scale residual patterns and flat blocks with the inverse flag, for every link table set."""
    bench = await start_bench(dut, 80000, 8)
    rng = bench.rng
    patterns = extreme_residuals()
    for _, luma, chroma in link_table_sets(rng):
        bench.set_tables(luma, chroma)
        blocks = [(block, (index % 6, chroma_bit, 0, 1, CAND_INTER))
                  for index, block in enumerate(patterns) for chroma_bit in (0, 1)]
        await bench.send(blocks)
        await bench.drain()
    bench.report("inverse_extreme")
    bench.report_inverse("inverse_extreme")
    # flat +-255 blocks reach the largest row and column results the widths must hold
    full_scale = 255 * 8 * 256
    assert bench.largest["A"] == full_scale and bench.largest["F"] == full_scale, (
        f"largest |A| {bench.largest['A']} and |F| {bench.largest['F']}, expected {full_scale}"
    )
    assert bench.flat_checked >= 9 * len(link_table_sets(rng)), f"{bench.flat_checked} DC-only blocks"
    record_metric("xfm_inverse_flat_blocks", bench.flat_checked, "blocks")


@cocotb.test()
async def xfm_inverse_dc_only(dut):
    """Every flat residual level gives a DC-only block whose inverse is (G(0) + 4) >> 3 in every sample."""
    bench = await start_bench(dut, 40000, 9)
    rng = bench.rng
    for luma, chroma in (([2] * 64, [3] * 64), ([rng.randint(2, 255) for _ in range(64)], [255] * 64)):
        bench.set_tables(luma, chroma)
        blocks = [([[level] * 8 for _ in range(8)], (rng.randrange(6), rng.randrange(2), 0, 1, CAND_INTRA))
                  for level in range(-255, 256)]
        await bench.send(blocks, gap_chance=0.05, max_gap=3)
        await bench.drain()
    bench.report("inverse_dc")
    bench.report_inverse("inverse_dc")
    assert bench.flat_checked == bench.inverse_checked == 2 * 511, (
        f"{bench.flat_checked} flat of {bench.inverse_checked} inverse blocks"
    )


@cocotb.test()
async def xfm_inverse_mixed(dut):
    """Blocks with and without the inverse flag back to back and with gaps, JPEG blocks still bit-exact."""
    bench = await start_bench(dut, 80000, 10)
    rng = bench.rng
    for chance, longest in ((0.0, 1), (0.15, 2), (0.05, 12), (0.4, 1)):
        for _, luma, chroma in link_table_sets(rng)[3:5]:
            bench.set_tables(luma, chroma)
            blocks = []
            for _ in range(150):
                if rng.random() < 0.5:
                    blocks.append((random_residual(rng), inverse_tag(rng)))
                else:
                    blocks.append((jpeg_block(random_block(rng)), jpeg_tag(rng)))
            await bench.send(blocks, gap_chance=chance, max_gap=longest)
            await bench.drain()
    latency = bench.report("inverse_mixed")
    inverse_latency = bench.report_inverse("inverse_mixed")
    assert latency == 12, f"column 0 {latency} cycles after the last row"
    assert 0 < bench.inverse_checked < bench.blocks_checked, (
        f"{bench.inverse_checked} inverse blocks of {bench.blocks_checked}"
    )
    cocotb.log.info("mixed: inverse latency %d cycles", inverse_latency)
