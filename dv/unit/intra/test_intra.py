import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import intra_ref
from jv_tb import record_metric, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
PIX_W = 8
RESID_W = 9
INV_W = 17
REC_DW = 128
SOURCE_BEATS = 24
CAND_INTRA = 2
OTHER_CANDS = (0, 1, 3)
XFM_LATENCY = 35
INV_MIN = -(1 << (INV_W - 1))
INV_MAX = (1 << (INV_W - 1)) - 1
GAP_TARGET = 12
COMMIT_TO_READY = 3
LUMA_GAP = 9
CHROMA_GAP = 2
INVERSE_TO_REC = 2


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count, signed=False):
    values = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values.append(value)
    return values


def pack_tag(block, chroma, last_block, inverse, cand):
    return (block << 5) | (chroma << 4) | (last_block << 3) | (inverse << 2) | cand


def unpack_tag(word):
    return {"block": (word >> 5) & 7, "chroma": (word >> 4) & 1, "last_block": (word >> 3) & 1,
            "inverse": (word >> 2) & 1, "cand": word & 3}


def planes_to_beats(planes):
    beats = [pack(planes["y"][j], PIX_W) for j in range(16)]
    for plane in ("cb", "cr"):
        for k in range(4):
            beats.append(pack(planes[plane][2 * k] + planes[plane][2 * k + 1], PIX_W))
    return beats


def make_planes(rng, style, level=None):
    """Sample content of one MB: random, flat, two-level, ramp or extreme values."""
    level = rng.randrange(256) if level is None else level

    def sample(row, col):
        if style == "flat":
            return level
        if style == "two":
            return min(255, level + rng.randrange(2))
        if style == "ramp":
            return (level + 3 * row + 5 * col) & 255
        if style == "rows":
            return (level + 7 * row) & 255
        if style == "columns":
            return (level + 7 * col) & 255
        if style == "extreme":
            return rng.choice((0, 1, 254, 255))
        return rng.randrange(256)

    return {
        "y": [[sample(j, i) for i in range(16)] for j in range(16)],
        "cb": [[sample(j, i) for i in range(8)] for j in range(8)],
        "cr": [[sample(j, i) for i in range(8)] for j in range(8)],
    }


def make_noise(rng, quiet=False):
    """Per block and sample, the offset the transform stand-in adds to the residual."""
    if quiet:
        return [[[0] * 8 for _ in range(8)] for _ in range(intra_ref.BLOCKS)]
    noise = []
    for _ in range(intra_ref.BLOCKS):
        wide = rng.random() < 0.15
        block = []
        for _ in range(8):
            row = []
            for _ in range(8):
                if wide and rng.random() < 0.2:
                    row.append(rng.choice((-1, 1)) * rng.randrange(300, 66000))
                else:
                    row.append(rng.randrange(-40, 41))
            block.append(row)
        noise.append(block)
    return noise


def inverse_rows(noise, residual):
    """Inverse rows r for a block: residual plus the block's noise, within the signed 17 bits."""
    return [[max(INV_MIN, min(INV_MAX, residual[y][x] + noise[y][x])) for x in range(8)]
            for y in range(8)]


class Frame:
    """MB plans of one frame in raster order."""

    def __init__(self, rng, columns, rows, slice_rows, styles, first_column=0,
                 intra_commit_rate=0.5, level=None, quiet_rate=0.0):
        self.plans = []
        for y in range(rows):
            for index in range(columns):
                x = first_column + index
                style = rng.choice(styles)
                mb_level = rng.randrange(256) if level is None else level
                self.plans.append({
                    "x": x,
                    "y": y,
                    "top": int(y % slice_rows != 0),
                    "left": int(index != 0),
                    "source": make_planes(rng, style, mb_level),
                    "noise": make_noise(rng, rng.random() < quiet_rate),
                    "commit_intra": rng.random() < intra_commit_rate,
                    "other": make_planes(rng, rng.choice(styles), mb_level),
                })


class IntraBench:
    """Cycle-based driver, transform stand-in and checker of jv_intra."""

    def __init__(self, dut, rng, stall=0.0, distract=0.0, gap=0.0):
        self.dut = dut
        self.rng = rng
        self.stall = stall
        self.distract = distract
        self.gap = gap
        self.cycle = 0
        self.chains = []
        self.owns = []
        self.gaps = []
        self.chroma_gaps = []
        self.mb_cycles = []
        self.ties = 0
        self.ties_not_dc = 0
        self.modes_seen = [0] * 4
        self.mbs_done = 0
        self.clear()

    def clear(self):
        self.picture = intra_ref.Picture()
        self.queue = []
        self.offer = None
        self.current = None
        self.schedule = {}
        self.expect_modes = []
        self.expect_res = []
        self.expect_rec = []
        self.expect_done = 0
        self.commit_end = None
        self.inverse_cycles = {}

    # stimulus

    def load_frame(self, frame):
        self.picture = intra_ref.Picture()
        self.queue.extend(frame.plans)

    def idle_inputs(self):
        dut = self.dut
        rng = self.rng
        dut.mb_valid_i.value = 0
        dut.mb_x_i.value = rng.getrandbits(8)
        dut.mb_y_i.value = rng.getrandbits(10)
        dut.mb_top_i.value = rng.getrandbits(1)
        dut.mb_left_i.value = 0
        dut.src_valid_i.value = 0
        dut.src_beat_i.value = rng.getrandbits(5)
        dut.src_data_i.value = rng.getrandbits(REC_DW)
        dut.res_ready_i.value = rng.getrandbits(1)
        dut.inv_valid_i.value = 0
        dut.inv_row_i.value = rng.getrandbits(8 * INV_W)
        dut.inv_y_i.value = rng.getrandbits(3)
        dut.inv_tag_i.value = rng.getrandbits(8)
        dut.cm_valid_i.value = 0
        dut.cm_beat_i.value = rng.getrandbits(5)
        dut.cm_data_i.value = rng.getrandbits(REC_DW)
        dut.frame_begin_i.value = 0
        dut.desc_i.value = rng.getrandbits(len(dut.desc_i))

    def drive(self):
        dut = self.dut
        rng = self.rng
        self.idle_inputs()

        if self.offer is None and self.current is None and self.queue:
            self.offer = self.queue.pop(0)
        if self.offer is not None:
            plan = self.offer
            dut.mb_valid_i.value = 1
            dut.mb_x_i.value = plan["x"]
            dut.mb_y_i.value = plan["y"]
            dut.mb_top_i.value = plan["top"]
            dut.mb_left_i.value = plan["left"]

        self.drive_src = None
        self.drive_cm = None
        mb = self.current
        if mb is not None and mb["started"] < self.cycle:
            if mb["src_next"] < len(mb["src_beats"]) and rng.random() >= mb["src_gap"]:
                beat = mb["src_order"][mb["src_next"]]
                dut.src_valid_i.value = 1
                dut.src_beat_i.value = beat
                dut.src_data_i.value = mb["src_beats"][beat]
                self.drive_src = beat
            src_finished = mb["src_next"] >= len(mb["src_beats"])
            intra_finished = mb["done_cycle"] is not None
            if src_finished and intra_finished and self.drive_src is None:
                if mb["commit_wait"] > 0:
                    mb["commit_wait"] -= 1
                elif rng.random() >= self.gap:
                    beat = mb["cm_next"]
                    dut.cm_valid_i.value = 1
                    dut.cm_beat_i.value = beat
                    dut.cm_data_i.value = mb["cm_beats"][beat]
                    self.drive_cm = beat

        self.drive_ready = int(rng.random() >= self.stall)
        dut.res_ready_i.value = self.drive_ready
        if self.cycle in self.schedule:
            tag, y, row = self.schedule.pop(self.cycle)
            self.inverse_cycles[(tag >> 5, y)] = self.cycle
            dut.inv_valid_i.value = 1
            dut.inv_tag_i.value = tag
            dut.inv_y_i.value = y
            dut.inv_row_i.value = pack(row, INV_W)
        elif rng.random() < self.distract:
            dut.inv_valid_i.value = 1
            dut.inv_tag_i.value = (rng.getrandbits(6) << 2) | rng.choice(OTHER_CANDS)

    # checks

    def start_mb(self, plan):
        def inverse(block, residual):
            return inverse_rows(plan["noise"][block], residual)

        result = intra_ref.intra_mb(self.picture, plan["x"], plan["y"], bool(plan["top"]),
                                    bool(plan["left"]), plan["source"], inverse)
        self.ties += result["ties"]
        self.ties_not_dc += result["ties_not_dc"]
        for block, mode in enumerate(result["modes"]):
            self.modes_seen[mode] += 1
            self.expect_modes.append((block, mode))
        for block in range(intra_ref.BLOCKS):
            for y in range(8):
                self.expect_res.append((block, y, result["residual"][block][y]))
                self.expect_rec.append((block, y, result["recon"][block][y]))
        self.expect_done += 1
        if plan["commit_intra"]:
            committed = result["planes"]
        else:
            committed = plan["other"]
        self.current = {
            "plan": plan,
            "started": self.cycle,
            "src_beats": planes_to_beats(plan["source"]),
            "src_next": 0,
            "src_order": self.source_order(),
            "src_gap": 0.95 if self.gap and self.rng.random() < 0.2 else self.gap,
            "cm_beats": planes_to_beats(committed),
            "committed": committed,
            "cm_next": 0,
            "commit_wait": self.rng.randrange(0, 6),
            "done_cycle": None,
            "modes": set(),
            "first_valid": {},
            "last_valid": {},
            "first_res": {},
            "last_res": {},
            "last_inv": {},
            "last_rec": {},
            "res_rows": {},
        }

    def source_order(self):
        """Record order mostly, some MBs with their source beats shuffled."""
        order = list(range(SOURCE_BEATS))
        if self.gap and self.rng.random() < 0.3:
            self.rng.shuffle(order)
        return order

    def sample(self):
        dut = self.dut
        ready = int(dut.mb_ready_o.value)
        if ready and self.commit_end is not None:
            assert self.cycle - self.commit_end == COMMIT_TO_READY, \
                f"cycle {self.cycle}: mb_ready_o rose {self.cycle - self.commit_end} cycles after the commit"
            self.commit_end = None
        if self.current is not None:
            assert not ready, f"cycle {self.cycle}: mb_ready_o high before the commit was written"
        if self.offer is not None and ready:
            plan = self.offer
            self.offer = None
            self.start_mb(plan)

        if int(dut.mode_valid_o.value):
            assert self.expect_modes, f"cycle {self.cycle}: unexpected mode_valid_o"
            block, mode = self.expect_modes.pop(0)
            got = (int(dut.mode_block_o.value), int(dut.mode_o.value))
            assert got == (block, mode), \
                f"cycle {self.cycle}: mode of block {got[0]} is {got[1]}, expected block {block} mode {mode}"
            self.current["modes"].add(block)
            self.current["mode_cycle_" + str(block)] = self.cycle

        if int(dut.res_valid_o.value):
            tag = unpack_tag(int(dut.res_tag_o.value))
            mb = self.current
            assert mb is not None, f"cycle {self.cycle}: residual row without an MB"
            block = tag["block"]
            mb["first_valid"].setdefault(block, self.cycle)
            if len(mb["res_rows"].get(block, [])) == 7:
                mb["last_valid"].setdefault(block, self.cycle)
            if block < intra_ref.LUMA_BLOCKS:
                assert block in mb["modes"] and mb["mode_cycle_" + str(block)] < self.cycle, \
                    f"cycle {self.cycle}: residual of block {block} before its mode"
            if self.drive_ready:
                self.take_residual(tag, unpack(int(dut.res_row_o.value), RESID_W, 8, True))

        if int(dut.rec_valid_o.value):
            assert self.expect_rec, f"cycle {self.cycle}: unexpected reconstructed row"
            block, y, row = self.expect_rec.pop(0)
            got_block = int(dut.rec_block_o.value)
            got_y = int(dut.rec_y_o.value)
            got_row = unpack(int(dut.rec_row_o.value), PIX_W, 8)
            assert (got_block, got_y) == (block, y), \
                f"cycle {self.cycle}: reconstructed block {got_block} row {got_y}, expected {block} {y}"
            assert got_row == row, \
                f"cycle {self.cycle}: block {block} row {y} reconstructed {got_row}, expected {row}"
            driven = self.inverse_cycles.pop((block, y))
            assert self.cycle - driven == INVERSE_TO_REC, \
                f"cycle {self.cycle}: reconstructed row {self.cycle - driven} cycles after its inverse row"
            if y == 7:
                self.current["last_rec"][block] = self.cycle

        if int(dut.done_o.value):
            mb = self.current
            assert self.expect_done == 1 and mb is not None, f"cycle {self.cycle}: unexpected done_o"
            assert not self.expect_rec and not self.expect_res and not self.expect_modes, \
                f"cycle {self.cycle}: done_o before the last reconstructed row"
            assert mb["done_cycle"] is None
            self.expect_done = 0
            mb["done_cycle"] = self.cycle
            self.measure(mb)

        if self.drive_src is not None:
            self.current["src_next"] += 1
        if self.drive_cm is not None:
            mb = self.current
            mb["cm_next"] += 1
            if mb["cm_next"] == len(mb["cm_beats"]):
                plan = mb["plan"]
                assert self.expect_done == 0 and not self.expect_rec, \
                    "commit finished while the intra candidate was still expected"
                self.picture.commit(plan["x"], plan["y"], mb["committed"])
                self.current = None
                self.commit_end = self.cycle
                self.mbs_done += 1

    def take_residual(self, tag, row):
        mb = self.current
        assert self.expect_res, f"cycle {self.cycle}: unexpected residual row"
        block, y, expected = self.expect_res.pop(0)
        want = {"block": block, "chroma": int(block >= 4), "last_block": int(block == 5),
                "inverse": 1, "cand": CAND_INTRA}
        assert tag == want, f"cycle {self.cycle}: residual tag {tag}, expected {want}"
        assert row == expected, \
            f"cycle {self.cycle}: block {block} residual row {y} is {row}, expected {expected}"
        mb["res_rows"].setdefault(block, []).append(row)
        if y == 0:
            mb["first_res"][block] = self.cycle
        if y == 7:
            mb["last_res"][block] = self.cycle
            r = inverse_rows(mb["plan"]["noise"][block], mb["res_rows"][block])
            word = pack_tag(block, tag["chroma"], tag["last_block"], 1, CAND_INTRA)
            for row_y in range(8):
                when = self.cycle + XFM_LATENCY + row_y
                assert when not in self.schedule, "transform stand-in output collision"
                self.schedule[when] = (word, row_y, r[row_y])
            mb["last_inv"][block] = self.cycle + XFM_LATENCY + 7

    def measure(self, mb):
        for block in range(intra_ref.BLOCKS):
            chain = mb["last_rec"][block] - mb["first_res"][block]
            transform = mb["last_inv"][block] - mb["last_res"][block]
            self.chains.append(chain)
            self.owns.append(chain - transform)
        self.gaps.append(mb["first_valid"][1] - mb["last_rec"][0])
        self.gaps.append(mb["first_valid"][3] - max(mb["last_rec"][1], mb["last_rec"][2]))
        self.mb_cycles.append(mb["done_cycle"] - mb["started"])
        for block in (4, 5):
            self.chroma_gaps.append(mb["first_valid"][block] - mb["last_valid"][block - 1])

    def outputs_quiet(self):
        dut = self.dut
        for name in ("mb_ready_o", "res_valid_o", "mode_valid_o", "rec_valid_o", "done_o"):
            assert not int(getattr(dut, name).value), f"cycle {self.cycle}: {name} high in reset"

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    async def run_until_idle(self, limit):
        for _ in range(limit):
            if not self.queue and self.offer is None and self.current is None \
                    and not self.schedule and int(self.dut.mb_ready_o.value):
                return
            await self.step()
        raise AssertionError(f"MBs not finished within {limit} cycles")

    async def reset(self, cycles):
        dut = self.dut
        self.clear()
        dut.rst_ni.value = 0
        for _ in range(cycles):
            self.idle_inputs()
            dut.mb_valid_i.value = self.rng.getrandbits(1)
            await ReadOnly()
            self.outputs_quiet()
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        dut.rst_ni.value = 1

    def check_drained(self):
        assert not self.expect_modes and not self.expect_res and not self.expect_rec
        assert self.expect_done == 0 and not self.schedule


async def setup(dut, stall=0.0, distract=0.0, gap=0.0, salt=0):
    rng = random.Random(SEED * 1000 + salt)
    bench = IntraBench(dut, rng, stall, distract, gap)
    bench.idle_inputs()
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await bench.reset(2)
    return bench


@cocotb.test()
async def test_frames_random(dut):
    """Random content over slices of one and two MB rows, with stalls and foreign inverse rows."""
    start_watchdog(dut.clk_i, 400_000)
    bench = await setup(dut, stall=0.35, distract=0.3, gap=0.3, salt=1)
    for slice_rows in (1, 2, 3):
        frame = Frame(bench.rng, 4, 4, slice_rows, ("random", "random", "ramp", "extreme"))
        bench.load_frame(frame)
        await bench.run_until_idle(150_000)
    bench.check_drained()
    assert bench.mbs_done == 48
    dut._log.info("modes chosen %s, ties %d", bench.modes_seen, bench.ties)
    assert all(count > 0 for count in bench.modes_seen), f"a mode was never chosen: {bench.modes_seen}"


@cocotb.test()
async def test_ties(dut):
    """Flat and two-level content, so several modes often reach the same SAD."""
    start_watchdog(dut.clk_i, 300_000)
    bench = await setup(dut, stall=0.2, distract=0.2, gap=0.1, salt=2)
    for slice_rows, style in ((1, "flat"), (2, "two"), (2, "rows"), (1, "columns"), (2, "flat")):
        frame = Frame(bench.rng, 3, 4, slice_rows, (style,), level=bench.rng.randrange(200),
                      quiet_rate=0.7)
        bench.load_frame(frame)
        await bench.run_until_idle(100_000)
    bench.check_drained()
    dut._log.info("modes chosen %s, ties %d, %d of them not won by DC", bench.modes_seen,
                  bench.ties, bench.ties_not_dc)
    assert bench.ties >= 40, f"only {bench.ties} blocks were decided by a tie"
    assert bench.ties_not_dc >= 5, f"only {bench.ties_not_dc} ties were won by a mode other than DC"


@cocotb.test()
async def test_last_columns(dut):
    """MBs in the last line-buffer columns, 252 to 255."""
    start_watchdog(dut.clk_i, 200_000)
    bench = await setup(dut, stall=0.2, distract=0.1, gap=0.2, salt=3)
    frame = Frame(bench.rng, 4, 3, 2, ("random", "ramp"), first_column=252)
    bench.load_frame(frame)
    await bench.run_until_idle(100_000)
    bench.check_drained()


@cocotb.test()
async def test_timing(dut):
    """No stalls or gaps: chain time of every block and the engine's own cycles."""
    start_watchdog(dut.clk_i, 200_000)
    bench = await setup(dut, salt=4)
    frame = Frame(bench.rng, 4, 3, 2, ("random",))
    bench.load_frame(frame)
    await bench.run_until_idle(100_000)
    bench.check_drained()
    chain = max(bench.chains)
    own = max(bench.owns)
    gap = max(bench.gaps)
    dut._log.info("chain %d..%d, own %d, gap %d..%d, MB start to done %d..%d",
                  min(bench.chains), chain, own, min(bench.gaps), gap,
                  min(bench.mb_cycles), max(bench.mb_cycles))
    record_metric("intra_chain_cycles", chain, "cycles")
    record_metric("intra_chain_own_cycles", own, "cycles")
    record_metric("intra_block_gap_cycles", gap, "cycles", target=GAP_TARGET, compare="<=")
    record_metric("intra_mb_cycles", max(bench.mb_cycles), "cycles")
    assert gap <= GAP_TARGET, f"{gap} cycles between a block's last reconstructed row and the next"
    assert set(bench.gaps) == {LUMA_GAP}, f"luma blocks started after {sorted(set(bench.gaps))} cycles"
    assert set(bench.chroma_gaps) == {CHROMA_GAP}, \
        f"chroma blocks started {sorted(set(bench.chroma_gaps))} cycles after the previous block"


@cocotb.test()
async def test_reset_mid_mb(dut):
    """Reset at random points inside MBs, then a new frame offered in the first cycle after it."""
    start_watchdog(dut.clk_i, 400_000)
    bench = await setup(dut, stall=0.3, distract=0.2, gap=0.2, salt=5)
    for trial in range(8):
        frame = Frame(bench.rng, 3, 3, 2, ("random", "two"))
        bench.load_frame(frame)
        stop = bench.rng.randrange(30, 1500)
        for _ in range(stop):
            await bench.step()
        await bench.reset(bench.rng.randrange(1, 4))
        bench.load_frame(Frame(bench.rng, 3, 2, 1 + trial % 2, ("random",)))
        await bench.run_until_idle(60_000)
        bench.check_drained()
