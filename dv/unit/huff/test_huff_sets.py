import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer

from jv_tb import WatchdogError, start_watchdog
from runner import WATCHDOG_TAG

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from jv_model import huffman  # noqa: E402

SEED = int(os.environ.get("JV_SEED", "1"))

SET_DEFAULT, SET_HALF0, SET_HALF1 = 0, 1, 2
SET_ID_MAX = 255
SWEEP_LEN = 256
BUILD_LIMIT = 40_000
CLOCK_NS = 2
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

    async def start(self, clock_impl="py"):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_NS, unit="ns", impl=clock_impl).start()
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

    async def frame_begin(self, adapt, parity=False, mode=None):
        """A frame start; returns whether set_changed_o pulsed in the cycle after it, and keeps the
        status of that cycle in begin_status."""
        dut = self.dut
        dut.desc_i.value = pack_fields(DESC_FIELDS, {"adapt_en": int(adapt), "mode": mode}, self.rng)
        dut.frame_begin_i.value = 1
        dut.parity_err_i.value = int(parity)
        await self.step()
        dut.frame_begin_i.value = 0
        dut.parity_err_i.value = 0
        await ReadOnly()
        changed = int(dut.set_changed_o.value)
        self.begin_status = self.status()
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
        await self.end_frame()
        return huffman.build_set(counts, "built")

    async def end_frame(self):
        """hist_frame_end_i of an adapting frame, then the build; returns with build_busy_o low."""
        dut = self.dut
        dut.hist_frame_end_i.value = 1
        await self.step()
        dut.hist_frame_end_i.value = 0
        await ReadOnly()
        self.dflt_trace.append(int(dut.new_dflt_o.value))
        assert int(dut.build_busy_o.value), "build_busy_o low in the cycle after hist_frame_end_i"
        start = get_sim_time("ns")

        # wait on the edge rather than per cycle, the wrap test runs hundreds of builds
        await First(FallingEdge(dut.build_busy_o), Timer(BUILD_LIMIT * CLOCK_NS, unit="ns"))
        await ReadOnly()
        self.dflt_trace.append(int(dut.new_dflt_o.value))
        self.cycle += round((get_sim_time("ns") - start) / CLOCK_NS)
        assert not int(dut.build_busy_o.value), f"build not done in {BUILD_LIMIT} cycles"
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    async def burst(self, table, symbol, count):
        """Holds one histogram event for count accepted transfers without waking up in every cycle."""
        dut = self.dut
        monitor = dut.u_event_count
        await ReadOnly()
        first = int(monitor.accepted_q.value)
        await RisingEdge(dut.clk_i)
        dut.hist_table_i.value = table
        dut.hist_symbol_i.value = symbol
        remaining = count
        while remaining > 0:
            dut.hist_valid_i.value = 1

            # the timer ends between two edges, so valid is sampled by exactly the next remaining edges
            await Timer(remaining * CLOCK_NS - 1, unit="ns")
            await RisingEdge(dut.clk_i)
            dut.hist_valid_i.value = 0
            self.cycle += remaining
            await ReadOnly()
            remaining = count - (int(monitor.accepted_q.value) - first)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        assert remaining == 0, f"burst of {count} events took {count - remaining}"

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

    async def dht_reads(self, requests):
        """(table, index) reads of the DHT store, one per cycle; returns the byte of each."""
        dut = self.dut
        results = []
        pending = list(requests) + [None, None]
        for index, request in enumerate(pending):
            if request is None:
                dut.dht_rd_en_i.value = 0
            else:
                dut.dht_rd_en_i.value = 1
                dut.dht_rd_table_i.value = request[0]
                dut.dht_rd_index_i.value = request[1]
            await ReadOnly()
            if index >= 2:
                results.append(int(dut.dht_rd_data_o.value))
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        return results

    async def check_dht(self, table_set, label):
        """BITS, HUFFVAL and the HUFFVAL count of the four JPEG tables of the current set."""
        await ReadOnly()
        counts = int(self.dut.dht_count_o.value)
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        jpeg_tables = range(huffman.TABLE_SIDE)
        for table in jpeg_tables:
            count = (counts >> (8 * table)) & 0xFF
            assert count == len(table_set[table].huffval), (
                f"{label}: dht_count_o of table {table} is {count}, expected {len(table_set[table].huffval)}")
        requests = [(table, index) for table in jpeg_tables
                    for index in range(16 + len(table_set[table].huffval))]
        data = await self.dht_reads(requests)
        for table in jpeg_tables:
            want = table_set[table].dht_bytes()
            seen = bytes(value for (read_table, _), value in zip(requests, data) if read_table == table)
            assert seen == want, f"{label}: DHT bytes of table {table} {seen.hex()}, expected {want.hex()}"

    async def sample_lookups(self, table_sets, label, count):
        """A random sample of look-ups in both sets."""
        requests = []
        for _ in range(count):
            table = self.rng.randrange(huffman.NUM_TABLES)
            requests.append((table, self.rng.choice(huffman.ALPHABETS[table]), self.rng.random() < 0.25))
        results = await self.lookups(requests)
        for (table, symbol, dflt), result in zip(requests, results):
            want = table_sets[int(dflt)][table].lookup(symbol) + (0,)
            assert result == want, (
                f"{label}: table {table} symbol {symbol:#x} flag {int(dflt)} gave {result}, expected {want}")

    def flip_parity(self, half, table, symbol):
        handle = self.dut.u_code.g_half[half].u_ram.mem_q[code_index(table, symbol)]
        word = int(handle.value)
        handle.value = word ^ (1 << PARITY_BIT)


class SetExpect:
    """Current set, identifier and back half after each frame start, build and parity error."""

    def __init__(self):
        self.current = SET_DEFAULT
        self.set_id = 0
        self.last_id = 0
        self.written = None
        self.pending = None
        self.parity = False
        self.new_dflt = 1
        self.tables = {SET_DEFAULT: huffman.DEFAULT_SET}

    def back_half(self):
        if self.current != SET_DEFAULT:
            return SET_HALF0 + SET_HALF1 - self.current
        if self.written is None:
            return SET_HALF0
        return SET_HALF0 + SET_HALF1 - self.written

    def built(self, table_set):
        half = self.back_half()
        self.written = half
        self.pending = half
        self.tables[half] = table_set

    def parity_error(self):
        self.parity = True
        self.new_dflt = 1

    def frame_begin(self, adapt, parity=False):
        """Returns whether the current set changes."""
        before = self.current
        if parity or self.parity:
            self.current = SET_DEFAULT
            self.set_id = 0
            self.pending = None
            self.parity = False
            self.new_dflt = 1
        elif adapt and self.pending is not None:
            self.current = self.pending
            self.pending = None
            self.last_id = self.last_id % SET_ID_MAX + 1
            self.set_id = self.last_id
            self.new_dflt = 0
        return int(self.current != before)

    def status(self):
        return self.current, self.set_id, self.new_dflt

    def table_sets(self):
        return self.tables[self.current], huffman.DEFAULT_SET


async def timer_watchdog(cycles):
    """A watchdog that does not wake up in every cycle."""
    await Timer(cycles * CLOCK_NS, unit="ns")
    raise WatchdogError(f"{WATCHDOG_TAG}: no completion within {cycles} cycles")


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


async def expect_begin(bench, expect, adapt, label, parity=False, mode=None):
    """A frame start checked against the expected set, identifier and set_changed_o pulse."""
    dut = bench.dut
    changed = await bench.frame_begin(adapt=adapt, parity=parity, mode=mode)
    want_changed = expect.frame_begin(adapt, parity)
    assert (changed, bench.begin_status) == (want_changed, expect.status()), (
        f"{label}: set_changed_o {changed} and set, identifier, new_dflt_o {bench.begin_status} in the cycle "
        f"after frame_begin_i, expected {want_changed} and {expect.status()}")
    await ReadOnly()
    assert not int(dut.set_changed_o.value), f"{label}: set_changed_o high for a second cycle"
    assert bench.status() == expect.status(), f"{label}: status {bench.status()}, expected {expect.status()}"
    assert int(dut.set_pending_o.value) == int(expect.pending is not None), f"{label}: set_pending_o"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1


async def pulse_parity(bench, expect):
    dut = bench.dut
    dut.parity_err_i.value = 1
    await bench.step()
    dut.parity_err_i.value = 0
    expect.parity_error()
    await ReadOnly()
    assert int(dut.new_dflt_o.value), "new_dflt_o low in the cycle after parity_err_i"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1


# installs after which parity errors hit that many frames in a row, twice after the 100th set so the
# second error falls in a frame of the default set, and once just after the wrap
PARITY_AFTER = {100: 2, SET_ID_MAX + 1: 1}
WRAP_INSTALLS = SET_ID_MAX + 2
WRAP_FULL_CHECKS = {0, 1, 2, 101, SET_ID_MAX - 1, SET_ID_MAX}
WRAP_CYCLE_LIMIT = 6_000_000


@cocotb.test()
async def test_set_id_wrap(dut):
    """Built sets take identifiers 1 to 255 and then 1 again, over frames of both modes, frames without
    adaptation and parity errors, which make the default set current without using an identifier."""
    rng = random.Random(SEED * 1000 + 41)
    bench = SetBench(dut, rng)
    cocotb.start_soon(timer_watchdog(WRAP_CYCLE_LIMIT))
    await bench.start(clock_impl="gpi")
    expect = SetExpect()
    await ReadOnly()
    assert bench.status() == expect.status(), f"after reset: {bench.status()}"
    await RisingEdge(dut.clk_i)
    bench.cycle += 1

    installed_ids = []
    parity_frames = 0
    frame = 0
    while len(installed_ids) < WRAP_INSTALLS:
        # a frame without adaptation now and then, which neither installs nor builds
        adapt = rng.random() >= 0.08
        label = f"frame {frame}"
        before = expect.current
        await expect_begin(bench, expect, adapt, label, mode=frame & 1)
        frame += 1
        if expect.current != before and expect.current != SET_DEFAULT:
            installed_ids.append(bench.begin_status[1])
            parity_frames = PARITY_AFTER.get(len(installed_ids), 0)
        if expect.current != before and expect.set_id in WRAP_FULL_CHECKS:
            await bench.check_lookups(expect.table_sets(), f"{label} set {expect.set_id}")
            await bench.check_dht(expect.tables[expect.current], f"{label} set {expect.set_id}")
        else:
            await bench.sample_lookups(expect.table_sets(), label, 24)

        if not adapt:
            dut.hist_frame_end_i.value = 1
            await bench.step()
            dut.hist_frame_end_i.value = 0
            await ReadOnly()
            assert not int(dut.build_busy_o.value), f"{label}: a build started in a frame without adaptation"
            await RisingEdge(dut.clk_i)
            bench.cycle += 1
            continue

        if parity_frames:
            parity_frames -= 1
            await pulse_parity(bench, expect)
            await bench.sample_lookups(expect.table_sets(), f"{label} after its parity error", 24)
        built = await bench.count_frame(random_events(rng, rng.randrange(20, 80)))
        expect.built(built)
        assert int(dut.set_pending_o.value), f"{label}: set_pending_o low after the build"

    assert installed_ids == list(range(1, SET_ID_MAX + 1)) + [1, 2], f"identifiers {installed_ids}"
    dut._log.info("%d frames, %d cycles", frame, bench.cycle)


COUNT_LIMIT = 1 << 24
SATURATION_TABLE = huffman.TABLE_DC_LUMA

# luma DC counts that make the saturated count visible in the code lengths: symbol 1 has weight
# 2^24 - 1, so symbol 0 is the heavier leaf and takes the 1-bit code only when its count stops at
# exactly 2^24 - 1, while the eight symbols of count 0 hang below symbol 1
SATURATION_COUNTS = {0: COUNT_LIMIT + 4095, 1: COUNT_LIMIT - 2}

# the fast variant starts from the counts that the totals less these events would have left
PRELOAD_SHORT = {0: 6144, 1: 1000}

# entry of a luma DC count in the histogram banks, the layout that the huff suite reads
HIST_DC_RAM = 2


def table_lengths(counts, weight_of):
    leaves = [(0, huffman.PSEUDO)] + [(weight_of(counts.get(symbol, 0)), symbol)
                                      for symbol in huffman.DC_ALPHABET]
    lengths = huffman.package_merge_lengths(leaves)
    return [lengths[symbol] for symbol in huffman.DC_ALPHABET]


def check_saturation_stimulus(counts):
    """The counts give other luma DC lengths for every wrong handling of a count past the limit."""
    saturated = table_lengths(counts, lambda count: min(count, huffman.HIST_SATURATE) + 1)
    wrong = {
        "saturating one lower": lambda count: min(count, huffman.HIST_SATURATE - 1) + 1,
        "wrapping": lambda count: count % COUNT_LIMIT + 1,
        "a weight of 24 bits": lambda count: (min(count, huffman.HIST_SATURATE) + 1) % COUNT_LIMIT,
    }
    for name, weight_of in wrong.items():
        assert table_lengths(counts, weight_of) != saturated, f"the luma DC counts cannot tell {name}"
    return saturated


def hist_entry(dut, bank, symbol):
    return dut.u_hist.g_bank[bank].g_ram[HIST_DC_RAM].u_ram.mem_q[symbol]


async def preload_counts(bench):
    """Sets the luma DC counts of the counting bank to the totals less PRELOAD_SHORT, a state that
    events alone would reach, after finding that bank with one real event."""
    dut = bench.dut
    await bench.burst(SATURATION_TABLE, 0, 1)

    # an event on another entry and idle cycles, so no pending write or bypass holds a luma DC count
    await bench.burst(huffman.TABLE_SIDE, 63, 1)
    await ClockCycles(dut.clk_i, 8)
    await ReadOnly()
    seen = [int(hist_entry(dut, bank, 0).value) for bank in range(2)]
    assert sorted(seen) == [0, 1], f"luma DC symbol 0 after one event reads {seen} in the two banks"
    bank = seen.index(1)
    await RisingEdge(dut.clk_i)
    for symbol, total in SATURATION_COUNTS.items():
        hist_entry(dut, bank, symbol).value = total - PRELOAD_SHORT[symbol]
    await RisingEdge(dut.clk_i)
    return dict(PRELOAD_SHORT), [(huffman.TABLE_SIDE, 63)]


async def run_saturation(dut, preload, cycle_limit):
    """A luma DC count past 2^24 - 1, its build, and two more builds from the two banks."""
    rng = random.Random(SEED * 1000 + 51)
    bench = SetBench(dut, rng)
    cocotb.start_soon(timer_watchdog(cycle_limit))
    await bench.start(clock_impl="gpi")
    expect = SetExpect()
    await expect_begin(bench, expect, True, "saturating frame")

    counts = [dict() for _ in range(huffman.NUM_TABLES)]
    if preload:
        remaining, extra = await preload_counts(bench)
        for table, symbol in extra:
            counts[table][symbol] = counts[table].get(symbol, 0) + 1
    else:
        remaining = dict(SATURATION_COUNTS)

    # symbol 0 crosses the limit after symbol 1 has been counted
    first_part = remaining[0] // 4
    await bench.burst(SATURATION_TABLE, 0, first_part)
    await bench.burst(SATURATION_TABLE, 1, remaining[1])
    await bench.burst(SATURATION_TABLE, 0, remaining[0] - first_part)
    counts[SATURATION_TABLE].update(SATURATION_COUNTS)
    lengths = check_saturation_stimulus(counts[SATURATION_TABLE])

    # a few events in the other tables
    events = [event for event in random_events(rng, 400) if event[0] != SATURATION_TABLE]
    for table, symbol in events:
        counts[table][symbol] = counts[table].get(symbol, 0) + 1
    await bench.count_frame(events)
    saturated = huffman.build_set(counts, "saturated")
    assert [saturated[SATURATION_TABLE].length[symbol] for symbol in huffman.DC_ALPHABET] == lengths
    expect.built(saturated)

    # the next two frames count into the other bank and then into the one that held the saturated count
    for number in range(1, 4):
        label = f"frame {number}, set built from frame {number - 1}"
        await expect_begin(bench, expect, True, label)
        await bench.check_lookups(expect.table_sets(), label)
        await bench.check_dht(expect.tables[expect.current], label)
        if number < 3:
            expect.built(await bench.count_frame(random_events(rng, 400)))
    dut._log.info("%d cycles", bench.cycle)


@cocotb.test()
async def test_hist_saturation_near_limit(dut):
    """A luma DC count preloaded 2,048 events below 2^24 - 1 is driven 4,096 events past it, stops there
    and enters the build with weight 2^24, and the next builds from the same bank start from zero."""
    await run_saturation(dut, preload=True, cycle_limit=200_000)
