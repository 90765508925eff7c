import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from jv_tb import start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
MAX_COLS = int(os.environ.get("MAX_COLS", "3"))
MAX_ROWS = int(os.environ.get("MAX_ROWS", "2"))
CYCLES = int(os.environ.get("GUARD_CYCLES", "12000"))

DC_SYMS = 12
CLEN_W = 5
LANES = 4
LEN_LAT = 2
ROW_END_BITS = 31
IN_FLIGHT_MAX = 7

CF_GRAY, CF_420, CF_422, CF_444 = range(4)
LUMA_BLOCKS = {CF_GRAY: 1, CF_420: 4, CF_422: 2, CF_444: 1}
CHROMA_BLOCKS = {CF_GRAY: 0, CF_420: 2, CF_422: 2, CF_444: 2}
MCU_SIZE = {CF_GRAY: (8, 8), CF_420: (16, 16), CF_422: (16, 8), CF_444: (8, 8)}

JOB_MCU, JOB_FILL, JOB_ABORT = range(3)
MCU_CODED, MCU_FALLBACK, MCU_FILL, MCU_ABORT = range(4)
TBL_DC_LUMA, TBL_AC_LUMA, TBL_DC_CHROMA, TBL_AC_CHROMA = range(4)
SYM_EOB, SYM_ZRL = 0x00, 0xF0

# T.81 Annex K code lengths of the DC categories, EOB and ZRL, luma then chroma
ANNEX_K_DC = ([2, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9], [2, 2, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11])
ANNEX_K_EOB = (4, 2)
ANNEX_K_ZRL = (11, 10)

DESC_FIELDS = (("mode", 1), ("chroma", 2), ("adapt_en", 1), ("qbank", 1), ("width", 13),
               ("height", 13), ("mcu_cols", 10), ("mcu_rows", 10), ("rows_per_slice", 10),
               ("budget", 32), ("lambda", 16), ("refresh_w", 8), ("hrange", 8), ("vrange", 8),
               ("frame_num", 16), ("ref_base0", 32), ("ref_base1", 32), ("ref_stride", 24),
               ("ref_chroma", 25), ("valid", 1))
JOB_FIELDS = (("kind", 2), ("slot", 1), ("mcu_x", 10), ("mcu_y", 10), ("first_in_slice", 1),
              ("last_in_row", 1), ("last_in_slice", 1), ("last_in_frame", 1), ("mv_x", 16),
              ("mv_y", 16))
JOB_BITS = sum(width for _, width in JOB_FIELDS)
DESC_BITS = sum(width for _, width in DESC_FIELDS)


def pack(fields, values, rng):
    word = 0
    for name, width in fields:
        value = values[name] if name in values else rng.getrandbits(width)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def allowance(bits):
    return bits + 8 * ((bits + 7) // 8)


class TableSet:
    """Code lengths of the DC categories, EOB and ZRL for luma and chroma."""

    def __init__(self, dc, eob, zrl):
        self.dc = [list(row) for row in dc]
        self.eob = list(eob)
        self.zrl = list(zrl)

    @classmethod
    def random(cls, rng):
        dc = [[rng.randint(1, 16) for _ in range(DC_SYMS)] for _ in range(2)]
        return cls(dc, [rng.randint(1, 16) for _ in range(2)], [rng.randint(1, 16) for _ in range(2)])

    def block_worst(self, chroma):
        return max(self.dc[chroma][c] + c for c in range(DC_SYMS)) + self.eob[chroma]

    def fallback_worst(self, cf):
        return LUMA_BLOCKS[cf] * self.block_worst(0) + CHROMA_BLOCKS[cf] * self.block_worst(1)

    def bound(self, cf):
        return allowance(self.fallback_worst(cf))

    def fill_bits(self, cf):
        return (LUMA_BLOCKS[cf] * (self.dc[0][0] + self.eob[0]) +
                CHROMA_BLOCKS[cf] * (self.dc[1][0] + self.eob[1]))

    def fallback_bits(self, cf, rng):
        """Exact bits of a fallback MCU with random DC categories."""
        total = 0
        for chroma, count in ((0, LUMA_BLOCKS[cf]), (1, CHROMA_BLOCKS[cf])):
            for _ in range(count):
                category = rng.randrange(DC_SYMS)
                total += self.dc[chroma][category] + category + self.eob[chroma]
        return total

    def length(self, table, symbol):
        chroma = table in (TBL_DC_CHROMA, TBL_AC_CHROMA)
        if table in (TBL_DC_LUMA, TBL_DC_CHROMA) and symbol < DC_SYMS:
            return self.dc[chroma][symbol]
        if table in (TBL_AC_LUMA, TBL_AC_CHROMA) and symbol == SYM_EOB:
            return self.eob[chroma]
        if table in (TBL_AC_LUMA, TBL_AC_CHROMA) and symbol == SYM_ZRL:
            return self.zrl[chroma]
        return None


def pack_tables(sets):
    dc = eob = zrl = 0
    for index, tables in enumerate(sets):
        for chroma in range(2):
            for category in range(DC_SYMS):
                shift = ((index * 2 + chroma) * DC_SYMS + category) * CLEN_W
                dc |= tables.dc[chroma][category] << shift
            eob |= tables.eob[chroma] << ((index * 2 + chroma) * CLEN_W)
            zrl |= tables.zrl[chroma] << ((index * 2 + chroma) * CLEN_W)
    return dc, eob, zrl


class Frame:
    """One frame descriptor with its tables and its jobs in raster order."""

    def __init__(self, rng, default):
        self.rng = rng
        self.cf = rng.randrange(4)
        self.cols = rng.randint(1, MAX_COLS)
        self.rows = rng.randint(1, MAX_ROWS)
        self.rows_per_slice = rng.randint(1, self.rows + 1)
        self.mode = 0
        width_step, height_step = MCU_SIZE[self.cf]
        self.width = self.cols * width_step - rng.randrange(width_step)
        self.height = self.rows * height_step - rng.randrange(height_step)
        self.current = default if rng.random() < 0.25 else TableSet.random(rng)
        self.default = default
        bad = rng.random()
        if bad < 0.04:
            self.mode = 1
        elif bad < 0.06:
            self.width = rng.choice([0, 4097 + rng.randrange(4000)])
        elif bad < 0.08:
            self.height = rng.choice([0, 2177 + rng.randrange(4000)])
        elif bad < 0.10:
            self.rows_per_slice = 0
        rows_max = min(self.rows_per_slice, self.rows)
        bound_max = max(self.current.bound(self.cf), self.default.bound(self.cf))
        need = ROW_END_BITS * rows_max + rows_max * self.cols * bound_max
        # budgets around the admission limit, so the guard often has to choose
        slack = rng.choice([0, 0, rng.randrange(64), rng.randrange(400), rng.randrange(4000)])
        self.budget = need + slack if rng.random() > 0.08 else max(0, need - 1 - rng.randrange(64))
        self.expect_reject = (self.mode == 1 or self.width == 0 or self.width > 4096 or
                              self.height == 0 or self.height > 2176 or
                              self.rows_per_slice == 0 or self.budget < need)
        # coded MCUs from sparse to far over budget
        self.coded_scale = rng.choice([bound_max // 2, bound_max, 2 * bound_max, 8 * bound_max])
        self.jobs = deque(self.raster())

    def desc(self, frame_num):
        values = {
            "mode": self.mode, "chroma": self.cf, "width": self.width, "height": self.height,
            "mcu_cols": self.cols, "mcu_rows": self.rows,
            "rows_per_slice": self.rows_per_slice, "budget": self.budget,
            "frame_num": frame_num & 0xFFFF, "valid": 1,
        }
        return pack(DESC_FIELDS, values, self.rng)

    def raster(self):
        slice_row = 0
        for y in range(self.rows):
            last_row = slice_row == self.rows_per_slice - 1 or y == self.rows - 1
            for x in range(self.cols):
                last_in_row = x == self.cols - 1
                yield {
                    "mcu_x": x, "mcu_y": y,
                    "first_in_slice": int(x == 0 and slice_row == 0),
                    "last_in_row": int(last_in_row),
                    "last_in_slice": int(last_in_row and last_row),
                    "last_in_frame": int(last_in_row and y == self.rows - 1),
                }
            slice_row = 0 if last_row else slice_row + 1

    def make_job(self, fields):
        if self.rng.random() < 0.15:
            fill = self.current.fill_bits(self.cf)
            return dict(fields, kind=JOB_FILL), fill, fill
        coded = self.rng.randrange(self.coded_scale + 1)
        fallback = self.current.fallback_bits(self.cf, self.rng)
        return dict(fields, kind=JOB_MCU), coded, fallback


class Environment:
    """Drives the harness inputs so that every assumption holds."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.default = TableSet(ANNEX_K_DC, ANNEX_K_EOB, ANNEX_K_ZRL)
        self.frame = None
        self.frame_num = 0
        self.phase = "idle"
        self.idle_cycles = rng.randrange(8)
        self.lane_requests = deque([None] * LEN_LAT)
        self.job = None
        self.job_word = 0
        self.job_index = 0
        self.job_open = False
        self.owed = deque()
        self.data_last = 0
        self.dropped = False
        self.abort_sent = False
        self.drop_at = None
        self.edge = (False, None, False)
        self.counts = {name: 0 for name in (
            "accepted", "rejected", "coded", "fallback", "fill", "abort", "coded_late",
            "reports", "drops", "slices")}

    def load(self, frame):
        dut = self.dut
        dut.desc_i.value = frame.desc(self.frame_num)
        dc, eob, zrl = pack_tables([frame.current, frame.default])
        dut.dc_table_i.value = dc
        dut.eob_table_i.value = eob
        dut.zrl_table_i.value = zrl

    def reset_inputs(self):
        dut = self.dut
        for name in ("frame_begin_i", "res_valid_i", "pk_drop_i", "pk_mcu_done_i",
                     "pk_data_bits_i", "cs_commit_ready_i", "len_rd_len_i", "res_job_i",
                     "res_coded_i", "res_fallback_i", "qt_min_ok_i"):
            getattr(dut, name).value = 0
        self.load(Frame(self.rng, self.default))

    def answer_lanes(self):
        """Answer the requests seen two cycles ago, with noise on idle lanes."""
        dut = self.dut
        valid = int(dut.len_rd_valid.value)
        dflt = int(dut.len_rd_dflt.value)
        tables = int(dut.len_rd_table.value)
        symbols = int(dut.len_rd_symbol.value)
        request = [((valid >> i) & 1, (dflt >> i) & 1, (tables >> (3 * i)) & 7,
                    (symbols >> (8 * i)) & 0xFF) for i in range(LANES)]
        self.lane_requests.append(request)
        due = self.lane_requests.popleft()
        word = 0
        for i in range(LANES):
            length = self.rng.randrange(32)
            if due is not None and due[i][0] and self.frame is not None:
                tables_used = self.frame.default if due[i][1] else self.frame.current
                known = tables_used.length(due[i][2], due[i][3])
                if known is not None:
                    length = known
            word |= length << (CLEN_W * i)
        dut.len_rd_len_i.value = word

    def account(self):
        """Handshakes of the last rising edge."""
        taken, commit_kind, reported = self.edge
        if reported:
            self.owed.popleft()
            self.counts["reports"] += 1
        if taken:
            self.job_open = True
            if self.job[0]["kind"] == JOB_ABORT:
                self.abort_sent = True
            else:
                self.frame.jobs.popleft()
        if commit_kind is not None:
            self.job_open = False
            fields, coded, fallback = self.job
            name = {MCU_CODED: "coded", MCU_FALLBACK: "fallback", MCU_FILL: "fill",
                    MCU_ABORT: "abort"}[commit_kind]
            self.counts[name] += 1
            if commit_kind == MCU_CODED and self.job_index >= 2:
                self.counts["coded_late"] += 1
            if commit_kind != MCU_ABORT:
                bits = coded if commit_kind == MCU_CODED else fallback
                self.owed.append((fields["first_in_slice"], bits))
                self.counts["slices"] += fields["last_in_slice"]
            self.job = None

    def step(self):
        """Called after each falling edge: account, read this cycle's outputs, drive inputs."""
        dut = self.dut
        rng = self.rng
        self.account()
        frame = self.frame

        # frame start, with the new shadow and set in the same cycle
        begin = 0
        if self.phase == "idle":
            if self.idle_cycles == 0:
                begin = 1
                self.frame_num += 1
                self.frame = frame = Frame(rng, self.default)
                self.load(frame)
                self.phase = "check"
                self.owed.clear()
                self.dropped = False
                self.abort_sent = False
                self.drop_at = rng.randrange(80) if rng.random() < 0.15 else None
            else:
                self.idle_cycles -= 1
        dut.frame_begin_i.value = begin

        # parity drop in the packer, an abort job from the next cycle on
        may_abort = self.dropped
        drop = 0
        if self.phase == "run" and self.drop_at is not None:
            if self.drop_at == 0:
                drop = 1
                self.dropped = True
                self.counts["drops"] += 1
                self.drop_at = None
            else:
                self.drop_at -= 1
        dut.pk_drop_i.value = drop

        # results in raster order, held while stalled, one abort after a drop
        if self.job is None and not self.job_open and self.phase == "run":
            if may_abort and frame.jobs and not self.abort_sent and rng.random() < 0.3:
                self.job = ({"kind": JOB_ABORT}, rng.getrandbits(16), rng.getrandbits(16))
                self.job_word = pack(JOB_FIELDS, self.job[0], rng)
            elif frame.jobs and not self.abort_sent and rng.random() < 0.6:
                fields = frame.jobs[0]
                self.job_index = 0 if fields["first_in_slice"] else self.job_index + 1
                self.job = frame.make_job(fields)
                self.job_word = pack(JOB_FIELDS, self.job[0], rng)
        offer = self.job is not None and not self.job_open
        if offer:
            dut.res_job_i.value = self.job_word
            dut.res_coded_i.value = self.job[1]
            dut.res_fallback_i.value = self.job[2]
        else:
            dut.res_job_i.value = rng.getrandbits(JOB_BITS)
            dut.res_coded_i.value = rng.getrandbits(16)
            dut.res_fallback_i.value = rng.getrandbits(16)
        dut.res_valid_i.value = int(offer)

        # packer reports in commit order, D between the codes and their allowance
        report = bool(self.owed) and rng.random() < 0.35
        value = rng.getrandbits(32)
        if report and not self.dropped:
            first, bits = self.owed[0]
            base = 0 if first else self.data_last
            most = (bits + 7) // 8
            stuffed = rng.choice([0, 0, rng.randrange(most + 1), most])
            value = base + bits + 8 * stuffed
        if report:
            self.data_last = value
        dut.pk_mcu_done_i.value = int(report)
        dut.pk_data_bits_i.value = value

        # commit handshake, held off while seven mcus are unreported
        commit_ready = len(self.owed) < IN_FLIGHT_MAX and rng.random() < 0.7
        dut.cs_commit_ready_i.value = int(commit_ready)

        # verdict, results start in the next cycle
        if self.phase == "check" and int(dut.verdict_valid.value):
            reject = int(dut.verdict_reject.value)
            assert reject == int(frame.expect_reject), "verdict differs from the test's own check"
            self.counts["rejected" if reject else "accepted"] += 1
            self.phase = "done" if reject else "run"

        # frame end
        quiet = self.job is None and not self.job_open and (not self.owed or self.dropped)
        if self.phase == "run" and quiet and (not frame.jobs or self.abort_sent):
            self.phase = "done"
        if self.phase == "done" and quiet:
            self.phase = "idle"
            self.idle_cycles = rng.randrange(6)

        self.answer_lanes()

        # handshakes at the next rising edge, from this cycle's outputs and inputs
        taken = offer and bool(int(dut.res_ready.value))
        commit_kind = None
        if commit_ready and int(dut.commit_valid.value):
            # kind is the leading field of jv_mcu_info_t, three bits wide
            commit_kind = int(dut.commit_info.value) >> (len(dut.commit_info) - 3)
        self.edge = (taken, commit_kind, report)


@cocotb.test()
async def test_guard_random(dut):
    """Random frames, results, reports, drops and stalls that keep every assumption."""
    rng = random.Random(SEED)
    assert len(dut.res_job_i) == JOB_BITS, "jv_job_t layout differs from the test's"
    assert len(dut.desc_i) == DESC_BITS, "jv_desc_t layout differs from the test's"
    env = Environment(dut, rng)
    env.reset_inputs()
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    start_watchdog(dut.clk_i, CYCLES + 1000)

    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        env.step()

    counts = env.counts
    dut._log.info("guard stimulus: %s", counts)
    minimum = {"accepted": 20, "rejected": 5, "coded": 50, "fallback": 20, "fill": 10,
               "coded_late": 10, "reports": 100, "slices": 20, "drops": 2, "abort": 1}
    short = {name: counts[name] for name, least in minimum.items() if counts[name] < least}
    assert not short, f"stimulus too thin to exercise the harness: {short}"
