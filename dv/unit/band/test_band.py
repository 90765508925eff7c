import os
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from band_ref import SEQ_MOD, BandModel, no_older
from jv_tb import record_metric, start_clock_and_reset, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
CHECK_LATENCY = 2
MV_MIN = -(1 << 15)
MV_MAX = (1 << 15) - 1
WIDTH_MAX = 255


class Bench:
    """Drives frame verdicts, column checks and left requests, and checks every answer."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.columns = int(os.environ.get("BAND_COLS", "256"))
        self.model = BandModel(self.columns)
        self.checks = deque()
        self.left_expected = None
        self.map_expected = None
        self.stats = Counter()
        self.frames = 0
        self.begun = False

    def idle_inputs(self):
        dut = self.dut
        dut.begin_i.value = 0
        dut.intra_i.value = 0
        dut.width_i.value = 0
        dut.cols_i.value = 1
        dut.chk_valid_i.value = 0
        dut.chk_x_i.value = 0
        dut.chk_mv_x_i.value = 0
        dut.left_x_i.value = 0

    async def reset(self, cycles=4):
        self.idle_inputs()
        await start_clock_and_reset(self.dut, reset_cycles=cycles)
        self.model.reset()
        self.checks.clear()
        self.left_expected = None
        self.begun = False

    async def reset_in_traffic(self, cycles):
        """Pull rst_ni low between two edges, as a reset in mid-traffic does."""
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        await ClockCycles(dut.clk_i, cycles)
        await ReadOnly()
        assert int(dut.chk_valid_o.value) == 0, "chk_valid_o high in reset"
        assert int(dut.left_ok_o.value) == 0, "left_ok_o high in reset"
        assert int(dut.band_o.value) == 0, "band_o not cleared by reset"
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset()
        self.checks.clear()
        self.left_expected = None
        self.begun = False

    def pick_vector(self, x, mb_cols):
        rng = self.rng
        kind = rng.randrange(6)
        if kind == 0:
            mv = rng.randint(-40, 40)
        elif kind == 1:
            # just past either side edge
            edge = rng.choice([-16 * x, 16 * (mb_cols - 1 - x)])
            mv = edge + rng.randint(-24, 24)
        elif kind == 2:
            mv = rng.randint(-16 * (mb_cols + 4), 16 * (mb_cols + 4))
        elif kind == 3:
            mv = rng.choice([MV_MIN, MV_MAX, MV_MIN + 15, MV_MAX - 15, 16, -16, 15, -15, 1, -1, 0])
        elif kind == 4:
            # into a column next to the band
            target = self.model.first + rng.choice([-1, 0, self.model.width - 1, self.model.width])
            mv = 16 * (target - x) + rng.randint(-15, 15)
        else:
            mv = rng.randint(MV_MIN, MV_MAX)
        return max(MV_MIN, min(MV_MAX, mv))

    async def cycle(self, begin=None, check_rate=0.7, left_rate=0.8):
        """One clock cycle: drive the inputs, then compare the outputs of this cycle."""
        dut = self.dut
        rng = self.rng
        model = self.model

        # a left request is answered from the records that hold in its own cycle
        left_expected = None
        left_x = 0
        if self.begun:
            left_x = rng.randrange(model.mb_cols) if rng.random() < 0.95 else 0
            left_expected = model.left_ok(left_x)
        dut.left_x_i.value = left_x

        # band_o and left_map_o change at the edge that ends the cycle of begin_i
        band_expected = model.band_fields() if self.begun else None
        map_expected = self.map_expected if self.begun else None

        if begin is not None:
            intra, width, frame_cols = begin
            dut.begin_i.value = 1
            dut.intra_i.value = int(intra)
            dut.width_i.value = width
            dut.cols_i.value = frame_cols
            model.accept(intra, width, frame_cols)
            self.map_expected = model.left_map()
            self.begun = True
            self.frames += 1
        else:
            dut.begin_i.value = 0
            dut.intra_i.value = rng.getrandbits(1)
            dut.width_i.value = rng.randrange(WIDTH_MAX + 1)

        # a check made in the cycle of begin_i sees the new records
        request = None
        if self.begun and rng.random() < check_rate:
            x = rng.randrange(model.mb_cols)
            if rng.random() < 0.3:
                # in the band or next to it
                x = rng.randint(model.first - 1, model.first + model.width)
                x = max(0, min(model.mb_cols - 1, x))
            mv = self.pick_vector(x, model.mb_cols)
            request = (x, mv, model.skip_ok(x), model.inter_ok(x, mv))
            dut.chk_valid_i.value = 1
            dut.chk_x_i.value = x
            dut.chk_mv_x_i.value = mv
            self.count_request(x, mv)
        else:
            dut.chk_valid_i.value = 0
            dut.chk_x_i.value = rng.randrange(1 << 8)
            dut.chk_mv_x_i.value = rng.randint(MV_MIN, MV_MAX)
        self.checks.append(request)

        await ReadOnly()
        self.compare_outputs(band_expected)
        self.compare_map(map_expected)
        await RisingEdge(dut.clk_i)
        self.left_expected = left_expected

    def count_request(self, x, mv):
        model = self.model
        columns = model.luma_columns(x, mv)
        self.stats["checks"] += 1
        self.stats[f"span_{len(columns)}"] += 1
        if 16 * x + mv < 0 or 16 * x + 15 + mv > 16 * model.mb_cols - 1:
            self.stats["past_edge"] += 1
        if model.width == 0:
            self.stats["rule_off"] += 1
            return
        if not model.skip_ok(x):
            self.stats["skip_fail"] += 1
        if not model.inter_ok(x, mv):
            self.stats["inter_fail"] += 1
            passing = [no_older(model.ref[c], model.cur[x]) for c in columns]
            if any(passing):
                self.stats["inter_fail_one_of_two"] += 1

    def compare_outputs(self, band_expected):
        dut = self.dut
        model = self.model
        if len(self.checks) > CHECK_LATENCY:
            request = self.checks.popleft()
        else:
            request = None
        valid = int(dut.chk_valid_o.value)
        skip_ok = int(dut.chk_skip_ok_o.value)
        inter_ok = int(dut.chk_inter_ok_o.value)
        if request is None:
            assert valid == 0, "chk_valid_o without a request two cycles earlier"
            assert skip_ok == 0 and inter_ok == 0, "check results high while chk_valid_o is low"
        else:
            x, mv, skip_expected, inter_expected = request
            assert valid == 1, f"no chk_valid_o for the request of column {x}"
            assert skip_ok == int(skip_expected), (
                f"frame {self.frames}: skip of column {x}: {skip_ok}, expected {int(skip_expected)}"
                f" (R_ref {model.ref[x]}, R_cur {model.cur[x]}, W {model.width})"
            )
            assert inter_ok == int(inter_expected), (
                f"frame {self.frames}: inter of column {x} with mv_x {mv}: {inter_ok}, expected"
                f" {int(inter_expected)} (columns {model.luma_columns(x, mv)}, W {model.width})"
            )
        if self.left_expected is not None:
            left = int(dut.left_ok_o.value)
            assert left == int(self.left_expected), (
                f"frame {self.frames}: left_ok_o {left}, expected {int(self.left_expected)}"
            )
            self.stats["left_checked"] += 1
            self.stats["left_fail"] += int(not self.left_expected)
        if band_expected is not None:
            band, first, seq = band_expected
            value = int(dut.band_o.value)
            seq_got = value & (SEQ_MOD - 1)
            first_got = (value >> 10) & 0x3FF
            band_got = value >> 20
            assert (band_got, first_got, seq_got) == (band, first, seq), (
                f"frame {self.frames}: band_o (band, first, seq) = {(band_got, first_got, seq_got)},"
                f" expected {(band, first, seq)}"
            )

    def compare_map(self, expected):
        """left_map_o holds the map of the last accepted frame in every cycle until the next begin_i."""
        if expected is None:
            return
        value = int(self.dut.left_map_o.value)
        if value != expected:
            wrong = [x for x in range(self.columns) if (value ^ expected) >> x & 1]
            raise AssertionError(
                f"frame {self.frames}: left_map_o differs at columns {wrong[:12]}, expected"
                f" {[(x, expected >> x & 1) for x in wrong[:12]]} (C {self.model.mb_cols}, W {self.model.width})")
        self.stats["map_checked"] += 1
        closed = sum(1 for x in range(1, self.model.mb_cols) if not expected >> x & 1)
        self.stats["map_closed"] += int(closed > 0)

    async def drain(self):
        for _ in range(CHECK_LATENCY + 1):
            await self.cycle(check_rate=0.0)

    async def frame(self, intra, width, frame_cols, length):
        await self.cycle(begin=(intra, width, frame_cols))
        for _ in range(length - 1):
            await self.cycle()


def random_width(rng, frame_cols):
    kind = rng.randrange(8)
    if kind == 0:
        return 0
    if kind == 1:
        return rng.randint(frame_cols, WIDTH_MAX) if frame_cols <= WIDTH_MAX else WIDTH_MAX
    if kind == 2:
        return WIDTH_MAX
    if kind <= 5:
        return rng.randint(1, min(8, WIDTH_MAX))
    return rng.randint(1, WIDTH_MAX)


def random_cols(rng, columns):
    choices = [1, 2, 3, columns, columns - 1, rng.randint(1, columns), rng.randrange(1, columns + 1, 2)]
    return max(1, min(columns, rng.choice(choices)))


async def run_sequence(bench, frames, intra_rate, size_rate, lengths, width_picker):
    rng = bench.rng
    frame_cols = random_cols(rng, bench.columns)
    for number in range(frames):
        intra = number == 0 or rng.random() < intra_rate
        # a size change is coded as an intra frame
        if number > 0 and rng.random() < size_rate:
            frame_cols = random_cols(rng, bench.columns)
            intra = True
        width = width_picker(rng, frame_cols)
        await bench.frame(intra, width, frame_cols, rng.randint(*lengths))
    await bench.drain()


def require(bench, name, least):
    count = bench.stats[name]
    assert count >= least, f"only {count} cases of {name}, at least {least} expected"


@cocotb.test()
async def band_random_frames(dut):
    """Random frames of every kind, long enough to wrap the sequence number several times."""
    rng = random.Random(SEED)
    bench = Bench(dut, rng)
    await bench.reset()
    frames = 4 * SEQ_MOD + 300
    start_watchdog(dut.clk_i, frames * 40 + 1000)
    await run_sequence(bench, frames, 0.02, 0.01, (1, 12), random_width)
    dut._log.info("checks: %s", dict(bench.stats))
    record_metric("band_random_checks", bench.stats["checks"])
    assert bench.model.seq != 0 and bench.frames >= 4 * SEQ_MOD
    wanted = [("skip_fail", 100), ("inter_fail", 100), ("rule_off", 100), ("past_edge", 100),
              ("span_1", 100)]
    # one column has neither a second luma column nor a left neighbour
    if bench.columns > 1:
        wanted += [("inter_fail_one_of_two", 20), ("left_fail", 100), ("span_2", 100), ("map_closed", 100)]
    for name, least in wanted:
        require(bench, name, least)


@cocotb.test()
async def band_narrow_sweep(dut):
    """One-column bands across the widest frame without an intra frame, records far apart."""
    rng = random.Random(SEED + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    frame_cols = bench.columns
    frames = 3 * frame_cols + 50
    start_watchdog(dut.clk_i, frames * 20 + 1000)
    await bench.frame(True, 1, frame_cols, 4)
    for _ in range(frames):
        await bench.frame(False, rng.choice([1, 1, 1, 2]), frame_cols, rng.randint(2, 8))
    await bench.drain()
    dut._log.info("checks: %s", dict(bench.stats))
    require(bench, "skip_fail", 50)
    require(bench, "inter_fail", 50)
    if bench.columns > 1:
        require(bench, "left_fail", 50)


@cocotb.test()
async def band_width_zero_seams(dut):
    """W switched from 8 to 0 and back: rules off while W = 0, band restarts at column 0."""
    rng = random.Random(SEED + 2)
    bench = Bench(dut, rng)
    await bench.reset()
    frame_cols = min(120, bench.columns)
    start_watchdog(dut.clk_i, 20000)
    await bench.frame(True, 8, frame_cols, 10)
    for _ in range(15):
        await bench.frame(False, 8, frame_cols, 30)
    for _ in range(3):
        await bench.frame(False, 0, frame_cols, 60)
        assert bench.model.band_fields()[0] == 0
    await bench.frame(False, 8, frame_cols, 30)
    assert bench.model.first == 0, "the band after W = 0 starts at column 0"
    for _ in range(20):
        await bench.frame(False, 8, frame_cols, 30)
    await bench.drain()
    require(bench, "rule_off", 50)
    require(bench, "skip_fail", 10)


@cocotb.test()
async def band_reset_in_traffic(dut):
    """A reset between frames and in the middle of checks clears records, p and the sequence."""
    rng = random.Random(SEED + 3)
    bench = Bench(dut, rng)
    await bench.reset()
    start_watchdog(dut.clk_i, 60000)
    for round_number in range(4):
        await run_sequence(bench, 300, 0.05, 0.02, (1, 10), random_width)
        for _ in range(rng.randint(0, 3)):
            await bench.cycle()
        await bench.reset_in_traffic(rng.randint(1, 3))
        # the first accepted link frame after reset takes sequence number 1 and p = 0
        await bench.frame(False, rng.randint(1, 20), random_cols(rng, bench.columns), 6)
        assert bench.model.seq == 1 and bench.model.first == 0
    await bench.drain()
