import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import sym_ref as ref
from jv_tb import record_metric, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))

COEF_W = 12
SYM_FIELDS = (("kind", 2), ("table", 3), ("symbol", 8), ("extra", 16), ("extra_len", 5),
              ("mcu_last", 1), ("slice_last", 1), ("frame_last", 1))
INFO_FIELDS = (("kind", 3), ("slot", 1), ("mcu_y", 10), ("dflt_set", 1), ("first_in_slice", 1),
               ("first_in_row", 1), ("last_in_row", 1), ("last_in_slice", 1), ("last_in_frame", 1),
               ("mb_type", 2), ("mvd_x", 10), ("mvd_y", 10), ("modes", 8))
INFO_BITS = sum(width for _, width in INFO_FIELDS)
DESC_FIELDS = (("mode", 1), ("chroma", 2), ("adapt_en", 1), ("qbank", 1), ("width", 13),
               ("height", 13), ("mcu_cols", 10), ("mcu_rows", 10), ("rows_per_slice", 10),
               ("budget", 32), ("lambda", 16), ("refresh_w", 8), ("hrange", 8), ("vrange", 8),
               ("frame_num", 16), ("ref_base0", 32), ("ref_base1", 32), ("ref_stride", 24),
               ("ref_chroma", 25), ("valid", 1))
DESC_BITS = sum(width for _, width in DESC_FIELDS)


def pack_fields(fields, values, rng):
    word = 0
    for name, width in fields:
        value = values.get(name)
        if value is None:
            value = rng.getrandbits(width)
        value = int(value) & ((1 << width) - 1)
        word = (word << width) | value
    return word


def unpack_fields(fields, word):
    values = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        values[name] = (word >> shift) & ((1 << width) - 1)
    return values


def random_block(rng, density, link):
    block = [0] * 64
    block[0] = rng.randint(-1023, 1023) if rng.random() < 0.8 else 0
    shape = rng.random()
    for k in range(1, 64):
        if rng.random() < density:
            magnitude = int(min(1023, rng.expovariate(1 / 10) + 1))
            block[k] = magnitude if rng.random() < 0.5 else -magnitude
    if shape < 0.1:
        # a lone far coefficient, so runs of 16 zeros and more come up
        block[1:] = [0] * 63
        block[ref.ZIGZAG[rng.randint(17, 63)]] = rng.choice((1, -1, 300))
    elif shape < 0.15:
        block[63] = rng.choice((1, -7))
    if not link and rng.random() < 0.3:
        block[0] = rng.randint(-100, 100)
    return block


def frame_mcus(rng, link, chroma, columns, rows, rows_per_slice, abort_after=None, drops=0.0):
    """MCUs of a frame; with drops, that share of link slices ends early at a random MB, some before their first."""
    mcus = []
    count = len(ref.LAYOUT[ref.CF_420 if link else chroma])
    end = None
    dflt = False
    for row in range(rows):
        for column in range(columns):
            first_in_slice = column == 0 and row % rows_per_slice == 0
            if first_in_slice:
                slice_mbs = min(rows_per_slice, rows - row) * columns
                end = rng.randrange(slice_mbs) if link and rng.random() < drops else None
                dflt = link and rng.random() < 0.5
                index = 0
            roll = rng.random()
            kind = ref.MCU_CODED if roll < 0.8 else ref.MCU_FALLBACK if roll < 0.9 else ref.MCU_FILL
            if end is not None and index >= end:
                kind = ref.MCU_DROP
            index += 1
            mcu = ref.Mcu(kind, [random_block(rng, rng.choice((0.05, 0.3)), link) for _ in range(count)])
            mcu.mcu_y = row
            mcu.dflt_set = dflt
            mcu.first_in_slice = first_in_slice
            mcu.first_in_row = column == 0
            mcu.last_in_row = column == columns - 1
            mcu.last_in_frame = mcu.last_in_row and row == rows - 1
            mcu.last_in_slice = mcu.last_in_row and ((row + 1) % rows_per_slice == 0 or mcu.last_in_frame)
            if link:
                mcu.mb_type = ref.MB_FALLBACK if kind == ref.MCU_FALLBACK else rng.randrange(4)
                mcu.mvd_x = rng.choice((0, rng.randint(-510, 510), 510, -510, 1, -1))
                mcu.mvd_y = rng.choice((0, rng.randint(-510, 510), 255, -256))
                mcu.modes = tuple(rng.randrange(4) for _ in range(4))
            mcus.append(mcu)
    if abort_after is not None:
        mcus = mcus[:abort_after] + [ref.Mcu(ref.MCU_ABORT)]
    return mcus


class SymBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.symbols = []
        self.hist = []
        self.frame_ends = 0
        self.commits = []
        self.sym_ready_p = 1.0
        self.hist_ready_p = 1.0
        self.write_gap = 0.0
        # slots alternate across frames
        self.slot = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.frame_begin_i.value = 0
        dut.cs_wr_en_i.value = 0
        dut.cs_commit_valid_i.value = 0
        dut.sym_ready_i.value = 0
        dut.hist_ready_i.value = 0
        dut.desc_i.value = self.rng.getrandbits(DESC_BITS)
        await ClockCycles(dut.clk_i, 3)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        assert len(dut.cs_commit_i) == INFO_BITS, "jv_mcu_info_t layout differs from the test's"
        self.cycle = 0

    async def step(self):
        dut = self.dut
        rng = self.rng
        dut.sym_ready_i.value = int(rng.random() < self.sym_ready_p)
        dut.hist_ready_i.value = int(rng.random() < self.hist_ready_p)
        await ReadOnly()
        if int(dut.sym_valid_o.value) and int(dut.sym_ready_i.value):
            symbol = unpack_fields(SYM_FIELDS, int(dut.sym_o.value))
            symbol["row"] = int(dut.sym_row_o.value)
            symbol["dflt"] = int(dut.sym_dflt_o.value)
            symbol["cycle"] = self.cycle
            self.symbols.append(symbol)
        if int(dut.hist_valid_o.value) and int(dut.hist_ready_i.value):
            self.hist.append((int(dut.hist_table_o.value), int(dut.hist_symbol_o.value)))
        if int(dut.hist_frame_end_o.value):
            self.frame_ends += 1
        free = int(dut.cs_free_o.value)
        ready = int(dut.cs_commit_ready_o.value)
        if ready and int(dut.cs_commit_valid_i.value):
            self.commits.append(self.cycle)
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        return free, ready

    async def run_frame(self, link, chroma, mcus, number, limit=200000):
        dut = self.dut
        rng = self.rng
        desc = {"mode": int(link), "chroma": chroma, "frame_num": number, "valid": 1}
        dut.desc_i.value = pack_fields(DESC_FIELDS, desc, rng)
        dut.frame_begin_i.value = 1
        await self.step()
        dut.frame_begin_i.value = 0
        self.symbols = []
        self.hist = []
        self.frame_ends = 0
        self.commits = []
        blocks = len(ref.LAYOUT[ref.CF_420 if link else chroma])
        free, ready = await self.step()
        for mcu in mcus:
            # a dropped MB takes no slot, so its slot field is noise
            if mcu.kind == ref.MCU_DROP:
                slot = rng.getrandbits(1)
            else:
                slot = self.slot
                self.slot ^= 1
            no_slot = mcu.kind in (ref.MCU_ABORT, ref.MCU_DROP)
            columns = [] if no_slot else [(b, u) for b in range(blocks) for u in range(8)]
            while columns:
                if (free >> slot) & 1 and rng.random() >= self.write_gap:
                    block, u = columns.pop(0)
                    dut.cs_wr_en_i.value = 1
                    dut.cs_wr_slot_i.value = slot
                    dut.cs_wr_block_i.value = block
                    dut.cs_wr_u_i.value = u
                    column = 0
                    for v in range(8):
                        column |= (mcu.blocks[block][8 * v + u] & ((1 << COEF_W) - 1)) << (COEF_W * v)
                    dut.cs_wr_col_i.value = column
                else:
                    dut.cs_wr_en_i.value = 0
                free, ready = await self.step()
            dut.cs_wr_en_i.value = 0
            values = {"kind": mcu.kind, "slot": slot, "mcu_y": mcu.mcu_y, "dflt_set": int(mcu.dflt_set),
                      "first_in_slice": mcu.first_in_slice, "first_in_row": mcu.first_in_row,
                      "last_in_row": mcu.last_in_row, "last_in_slice": mcu.last_in_slice,
                      "last_in_frame": mcu.last_in_frame, "mb_type": mcu.mb_type, "mvd_x": mcu.mvd_x,
                      "mvd_y": mcu.mvd_y,
                      "modes": sum(mode << (2 * block) for block, mode in enumerate(mcu.modes))}
            dut.cs_commit_i.value = pack_fields(INFO_FIELDS, values, rng)
            dut.cs_commit_valid_i.value = 1
            while True:
                free, ready = await self.step()
                if ready:
                    break
            dut.cs_commit_valid_i.value = 0
        # the frame's last symbol can still wait for sym_ready_i after its histogram events
        for _ in range(limit):
            if self.frame_ends and self.symbols and self.symbols[-1]["frame_last"]:
                break
            await self.step()
        assert self.frame_ends == 1, f"frame {number}: hist_frame_end_o pulsed {self.frame_ends} times"
        for _ in range(rng.randint(2, 8)):
            await self.step()
        assert int(dut.sym_le1_o.value), f"frame {number}: sym_le1_o low after the frame"

    def check(self, expected, label, link=False):
        got = self.symbols
        for index, (have, want) in enumerate(zip(got, expected)):
            want_fields = {"kind": want.kind, "mcu_last": int(want.mcu_last), "slice_last": int(want.slice_last),
                           "frame_last": int(want.frame_last)}
            if want.kind in (ref.SK_CODE, ref.SK_RAW):
                want_fields.update(symbol=want.symbol, extra=want.extra, extra_len=want.extra_len)
            if want.kind == ref.SK_CODE:
                want_fields.update(table=want.table)
            if link:
                want_fields.update(row=want.row, dflt=int(want.dflt))
            have_fields = {name: have[name] for name in want_fields}
            assert have_fields == want_fields, f"{label} symbol {index}: got {have_fields}, expected {want_fields}"
        assert len(got) == len(expected), f"{label}: {len(got)} symbols, expected {len(expected)}"
        events = [(sym.table, sym.symbol) for sym in expected if sym.kind == ref.SK_CODE]
        assert self.hist == events, f"{label}: {len(self.hist)} histogram events, expected {len(events)}"


async def begin(dut, offset):
    rng = random.Random(SEED * 1000 + offset)
    bench = SymBench(dut, rng)
    await bench.start()
    return bench, rng


@cocotb.test()
async def test_link_symbols(dut):
    """Link MBs of every type, fill and fallback, in slices, with backpressure on both outputs."""
    bench, rng = await begin(dut, 1)
    start_watchdog(dut.clk_i, 400000)
    types = [0, 0, 0, 0]
    for number in range(6):
        columns, rows = rng.randint(1, 4), rng.randint(1, 3)
        mcus = frame_mcus(rng, True, ref.CF_420, columns, rows, rng.randint(1, rows))
        bench.sym_ready_p = rng.choice((1.0, 0.7, 0.3))
        bench.hist_ready_p = rng.choice((1.0, 0.5))
        bench.write_gap = rng.choice((0.0, 0.5))
        await bench.run_frame(True, rng.randrange(4), mcus, number)
        expected = ref.link_symbols(mcus)
        bench.check(expected, f"link frame {number}", link=True)
        for mcu in mcus:
            types[mcu.mb_type if mcu.kind == ref.MCU_CODED else ref.MB_FALLBACK] += 1
    dut._log.info("MB types skip %d, inter %d, intra %d, fallback %d", *types)
    assert all(types), f"an MB type never came up: {types}"


@cocotb.test()
async def test_link_abort_and_jpeg(dut):
    """A link frame ended by an abort, and JPEG frames around link frames, which keep their DC differences."""
    bench, rng = await begin(dut, 2)
    start_watchdog(dut.clk_i, 400000)
    plan = [(False, ref.CF_420, None), (True, ref.CF_420, 3), (False, ref.CF_422, None),
            (True, ref.CF_GRAY, None), (False, ref.CF_444, 2), (False, ref.CF_GRAY, None)]
    for number, (link, chroma, abort_after) in enumerate(plan):
        columns, rows = rng.randint(1, 4), rng.randint(1, 3)
        mcus = frame_mcus(rng, link, chroma, columns, rows, rng.randint(1, rows), abort_after)
        bench.sym_ready_p = rng.choice((1.0, 0.5))
        bench.hist_ready_p = rng.choice((1.0, 0.6))
        await bench.run_frame(link, chroma, mcus, number)
        expected = ref.link_symbols(mcus) if link else ref.jpeg_symbols(mcus, chroma)
        bench.check(expected, f"{'link' if link else 'JPEG'} frame {number}", link=link)


@cocotb.test()
async def test_link_dropped(dut):
    """Slices that end early and slices of dropped MBs alone, next to coded ones, with backpressure."""
    bench, rng = await begin(dut, 3)
    start_watchdog(dut.clk_i, 400000)
    seen = {"tail": 0, "whole": 0, "last_frame": 0}
    for number in range(10):
        columns, rows = rng.randint(1, 5), rng.randint(1, 4)
        rows_per_slice = rng.randint(1, rows)
        mcus = frame_mcus(rng, True, ref.CF_420, columns, rows, rows_per_slice, drops=0.7)
        if number == 0:
            # every MB of the frame dropped, the frame's end carried by a dropped MB
            for mcu in mcus:
                mcu.kind = ref.MCU_DROP
        bench.sym_ready_p = rng.choice((1.0, 0.7, 0.3))
        bench.hist_ready_p = rng.choice((1.0, 0.5))
        bench.write_gap = rng.choice((0.0, 0.5))
        await bench.run_frame(True, ref.CF_420, mcus, number)
        expected = ref.link_symbols(mcus)
        bench.check(expected, f"link frame {number} with drops", link=True)
        start = 0
        for index, mcu in enumerate(mcus):
            if mcu.first_in_slice:
                start = index
            if mcu.last_in_slice:
                kinds = [m.kind for m in mcus[start:index + 1]]
                if all(kind == ref.MCU_DROP for kind in kinds):
                    seen["whole"] += 1
                elif kinds[-1] == ref.MCU_DROP:
                    seen["tail"] += 1
        seen["last_frame"] += int(mcus[-1].kind == ref.MCU_DROP)
    dut._log.info("slices ending early %d, slices of drops alone %d, frames ending on a drop %d",
                  seen["tail"], seen["whole"], seen["last_frame"])
    assert all(seen.values()), f"a drop case never came up: {seen}"


@cocotb.test()
async def test_drop_rate(dut):
    """A slice of 240 dropped MBs after a coded one passes in a few hundred cycles."""
    bench, rng = await begin(dut, 4)
    start_watchdog(dut.clk_i, 200000)
    columns, rows = 60, 4
    mcus = frame_mcus(rng, True, ref.CF_420, columns, rows, rows)
    for mcu in mcus:
        mcu.kind = ref.MCU_DROP
    lead = frame_mcus(rng, True, ref.CF_420, 1, 1, 1)[0]
    lead.last_in_row = lead.last_in_slice = lead.last_in_frame = False
    lead.kind = ref.MCU_CODED
    lead.dflt_set = mcus[0].dflt_set
    mcus = [lead] + mcus
    for mcu in mcus[1:]:
        mcu.first_in_slice = mcu.first_in_row = False
    bench.sym_ready_p = 1.0
    bench.hist_ready_p = 1.0
    await bench.run_frame(True, ref.CF_420, mcus, 1)
    bench.check(ref.link_symbols(mcus), "slice of dropped MBs", link=True)
    first_drop = bench.commits[1]
    end = bench.symbols[-1]["cycle"]
    cycles = end - first_drop + 1
    dut._log.info("240 dropped MBs: %d cycles from the first drop commit to the row end", cycles)
    record_metric("sym_dropped_mb_cycles", round(cycles / 240, 2), "cycles/MB")
    assert cycles <= 400, f"240 dropped MBs took {cycles} cycles"
