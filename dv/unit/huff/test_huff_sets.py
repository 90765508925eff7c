import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from jv_tb import start_watchdog

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from jv_model import huffman  # noqa: E402

SEED = int(os.environ.get("JV_SEED", "1"))

SET_DEFAULT, SET_HALF0, SET_HALF1 = 0, 1, 2
SWEEP_LEN = 256
BUILD_LIMIT = 40_000
PARITY_BIT = 21
CODE_BASES = (0, 12, 174, 186, 348)
DESC_FIELDS = (("mode", 1), ("chroma", 2), ("adapt_en", 1), ("qbank", 1), ("width", 13),
               ("height", 13), ("mcu_cols", 10), ("mcu_rows", 10), ("rows_per_slice", 10),
               ("budget", 32), ("lambda", 16), ("refresh_w", 8), ("hrange", 8), ("vrange", 8),
               ("frame_num", 16), ("ref_base0", 32), ("ref_base1", 32), ("ref_stride", 24),
               ("ref_chroma", 25), ("valid", 1))


def pack_fields(fields, values, rng):
    word = 0
    for name, width in fields:
        value = values.get(name)
        if value is None:
            value = rng.getrandbits(width)
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def code_index(table, symbol):
    """Entry of a symbol in the code table, as the unit interface manual lays it out."""
    if table in (huffman.TABLE_DC_LUMA, huffman.TABLE_DC_CHROMA, huffman.TABLE_SIDE):
        position = symbol
    elif symbol == huffman.EOB:
        position = 0
    elif symbol == huffman.ZRL:
        position = 1
    else:
        position = (symbol >> 4) * 10 + (symbol & 0xF) + 1
    return CODE_BASES[table] + position


class SetBench:
    """Drives jv_huff alone: sweep, frames with histogram events, code look-ups and parity errors."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.dflt_trace = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for name in ("sweep_valid_i", "frame_begin_i", "hist_valid_i", "hist_frame_end_i", "parity_err_i",
                     "lk_valid_i", "lk_dflt_i", "dht_rd_en_i"):
            getattr(dut, name).value = 0
        dut.len_rd_valid_i.value = 0
        dut.desc_i.value = pack_fields(DESC_FIELDS, {"adapt_en": 1}, self.rng)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        for index in range(SWEEP_LEN):
            dut.sweep_valid_i.value = 1
            dut.sweep_index_i.value = index
            await self.step()
        dut.sweep_valid_i.value = 0
        await self.step()

    async def step(self):
        await ReadOnly()
        self.dflt_trace.append(int(self.dut.new_dflt_o.value))
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    def status(self):
        dut = self.dut
        return int(dut.cur_set_o.value), int(dut.set_id_o.value), int(dut.new_dflt_o.value)

    async def frame_begin(self, adapt, parity=False):
        """A frame start; returns whether set_changed_o pulsed in the cycle after it."""
        dut = self.dut
        dut.desc_i.value = pack_fields(DESC_FIELDS, {"adapt_en": int(adapt)}, self.rng)
        dut.frame_begin_i.value = 1
        dut.parity_err_i.value = int(parity)
        await self.step()
        dut.frame_begin_i.value = 0
        dut.parity_err_i.value = 0
        await ReadOnly()
        changed = int(dut.set_changed_o.value)
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        return changed

    async def count_frame(self, events):
        """Histogram events of an adapting frame, its end, and the build that follows."""
        dut = self.dut
        counts = [dict() for _ in range(huffman.NUM_TABLES)]
        for table, symbol in events:
            dut.hist_valid_i.value = 1
            dut.hist_table_i.value = table
            dut.hist_symbol_i.value = symbol
            while True:
                await ReadOnly()
                ready = int(dut.hist_ready_o.value)
                await RisingEdge(dut.clk_i)
                self.cycle += 1
                if ready:
                    break
            counts[table][symbol] = counts[table].get(symbol, 0) + 1
        dut.hist_valid_i.value = 0
        dut.hist_frame_end_i.value = 1
        await self.step()
        dut.hist_frame_end_i.value = 0
        await self.step()
        busy = True
        for _ in range(BUILD_LIMIT):
            await ReadOnly()
            busy = int(dut.build_busy_o.value)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not busy:
                break
        assert not busy, f"build not done in {BUILD_LIMIT} cycles"
        return huffman.build_set(counts, "built")

    async def lookups(self, requests):
        """(table, symbol, dflt) look-ups, one per cycle; returns (code, length, perr) of each."""
        dut = self.dut
        results = []
        pending = list(requests) + [None, None]
        for index, request in enumerate(pending):
            if request is None:
                dut.lk_valid_i.value = 0
            else:
                table, symbol, dflt = request
                dut.lk_valid_i.value = 1
                dut.lk_table_i.value = table
                dut.lk_symbol_i.value = symbol
                dut.lk_dflt_i.value = int(dflt)
            await ReadOnly()
            if index >= 2:
                results.append((int(dut.lk_code_o.value), int(dut.lk_len_o.value), int(dut.lk_perr_o.value)))
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        return results

    async def check_lookups(self, table_sets, label, corrupt=None):
        """Every symbol of every table with the flag low and high; table_sets is (flag low, flag high)."""
        requests = [(table, symbol, dflt) for table, alphabet in enumerate(huffman.ALPHABETS)
                    for symbol in alphabet for dflt in (False, True)]
        self.rng.shuffle(requests)
        results = await self.lookups(requests)
        assert len(results) == len(requests)
        for (table, symbol, dflt), (code, length, perr) in zip(requests, results):
            want_code, want_length = table_sets[int(dflt)][table].lookup(symbol)
            want_perr = int(corrupt is not None and not dflt and (table, symbol) == corrupt)
            assert (code, length, perr) == (want_code, want_length, want_perr), (
                f"{label}: table {table} symbol {symbol:#x} flag {int(dflt)} gave code {code:#x} length "
                f"{length} parity {perr}, expected {want_code:#x}, {want_length}, {want_perr}")

    def flip_parity(self, half, table, symbol):
        handle = self.dut.u_code.g_half[half].u_ram.mem_q[code_index(table, symbol)]
        word = int(handle.value)
        handle.value = word ^ (1 << PARITY_BIT)


def random_events(rng, count):
    events = []
    for _ in range(count):
        table = rng.randrange(huffman.NUM_TABLES)
        alphabet = huffman.ALPHABETS[table]
        # a skewed choice, so the built codes differ from the default set
        symbol = alphabet[min(int(rng.expovariate(0.3)), len(alphabet) - 1)]
        events.append((table, symbol))
    return events


@cocotb.test()
async def test_parity_default_per_slice(dut):
    """A parity error raises new_dflt_o at once, the open frame keeps its half, the next frame uses the
    default set and the identifier count continues."""
    rng = random.Random(SEED * 1000 + 21)
    bench = SetBench(dut, rng)
    start_watchdog(dut.clk_i, 400_000)
    await bench.start()
    default = huffman.DEFAULT_SET
    await ReadOnly()
    assert bench.status() == (SET_DEFAULT, 0, 1), f"after reset: set, identifier, new_dflt_o {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    await bench.check_lookups((default, default), "after reset")

    # a frame whose counts build the first set into half 0
    await bench.frame_begin(adapt=True)
    first = await bench.count_frame(random_events(rng, 400))
    assert int(dut.set_pending_o.value) and bench.status() == (SET_DEFAULT, 0, 1)

    # its installation
    changed = await bench.frame_begin(adapt=True)
    await ReadOnly()
    assert changed and bench.status() == (SET_HALF0, 1, 0), f"after installing: {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    await bench.check_lookups((first, default), "first built set")

    # a parity error inside the frame, while the frame counts for the next build
    table = huffman.TABLE_AC_LUMA
    symbol = first[table].huffval[-1]
    bench.flip_parity(0, table, symbol)
    await bench.check_lookups((first, default), "corrupted entry", corrupt=(table, symbol))
    dut.parity_err_i.value = 1
    await bench.step()
    dut.parity_err_i.value = 0
    mark = len(bench.dflt_trace)
    await ReadOnly()
    assert bench.status() == (SET_HALF0, 1, 1), f"after the parity error: {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    await bench.check_lookups((first, default), "open frame after the parity error", corrupt=(table, symbol))
    second = await bench.count_frame(random_events(rng, 300))
    assert int(dut.set_pending_o.value), "no set pending after the second build"

    # the next frame starts on the default set and drops the pending one
    changed = await bench.frame_begin(adapt=True)
    await ReadOnly()
    assert changed and bench.status() == (SET_DEFAULT, 0, 1), f"frame after the parity error: {bench.status()}"
    assert not int(dut.set_pending_o.value), "the set built before the frame start is still pending"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    assert all(bench.dflt_trace[mark:]), "new_dflt_o dropped between the parity error and the frame start"
    await bench.check_lookups((default, default), "default set after the parity error")
    del second

    # a set built after that frame start is installed with the next identifier
    third = await bench.count_frame(random_events(rng, 500))
    changed = await bench.frame_begin(adapt=True)
    await ReadOnly()
    assert changed and bench.status() == (SET_HALF0, 2, 0), f"third set: {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    await bench.check_lookups((third, default), "third built set")

    # a parity error in the cycle of a frame start makes that frame use the default set
    changed = await bench.frame_begin(adapt=False, parity=True)
    await ReadOnly()
    assert changed and bench.status() == (SET_DEFAULT, 0, 1), f"parity error at a frame start: {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    await bench.check_lookups((default, default), "parity error at a frame start")
