import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import huff_check
import huff_ref
from jv_tb import record_metric, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
NUM_TABLES = 5
COUNT_MAX = (1 << 24) - 1
SWEEP_LEN = 256
BUILD_LIMIT = 40_000
TABLE_NAMES = ["dc_luma", "ac_luma", "dc_chroma", "ac_chroma", "side"]
AC_TABLES = (1, 3)


def ram_location(table, symbol):
    """Histogram ram and address of a count, as laid out inside jv_huff_hist (backdoor only)."""
    if table == 1:
        return 0, symbol
    if table == 3:
        return 1, symbol
    if table == 0:
        return 2, symbol & 0xF
    if table == 2:
        return 2, 16 | (symbol & 0xF)
    return 2, 64 | (symbol & 0x3F)


def alphabet_of(table):
    return huff_ref.ALPHABETS[table]


class HuffBench:
    """Drives jv_huff_unit_tb: sweep, histogram events, swaps, bank reads and builds."""

    def __init__(self, dut):
        self.dut = dut
        self.counting = 0
        self.cycle = 0
        for name in ("sweep_valid_i", "sweep_index_i", "hist_valid_i", "hist_table_i",
                     "hist_symbol_i", "swap_i", "tb_rd_valid_i", "tb_rd_table_i",
                     "tb_rd_symbol_i", "tb_rd_clear_i", "start_i"):
            getattr(dut, name).value = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        for name in ("sweep_valid_i", "hist_valid_i", "swap_i", "tb_rd_valid_i", "start_i"):
            getattr(self.dut, name).value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        self.dut.rst_ni.value = 1
        self.counting = 0
        await RisingEdge(self.dut.clk_i)

    async def sweep(self):
        """The sweep of jv_regs; both ready outputs stay low until its last index."""
        dut = self.dut
        for index in range(SWEEP_LEN):
            dut.sweep_valid_i.value = 1
            dut.sweep_index_i.value = index
            await ReadOnly()
            assert int(dut.hist_ready_o.value) == 0, f"hist_ready_o high during sweep {index}"
            assert int(dut.rd_ready_o.value) == 0, f"rd_ready_o high during sweep {index}"
            await RisingEdge(dut.clk_i)
        dut.sweep_valid_i.value = 0
        await ReadOnly()
        assert int(dut.hist_ready_o.value) == 1, "hist_ready_o low after the sweep"
        await RisingEdge(dut.clk_i)

    def backdoor(self, bank, table, symbol, count):
        ram, addr = ram_location(table, symbol)
        self.dut.u_hist.g_bank[bank].g_ram[ram].u_ram.mem_q[addr].value = count

    def peek(self, bank, table, symbol):
        ram, addr = ram_location(table, symbol)
        return int(self.dut.u_hist.g_bank[bank].g_ram[ram].u_ram.mem_q[addr].value)

    def preload(self, histogram):
        """Write a histogram into the counting bank through the ram model."""
        for table in range(NUM_TABLES):
            for symbol in alphabet_of(table):
                self.backdoor(self.counting, table, symbol, histogram[table].get(symbol, 0))

    async def drive(self, items, rng=None, gap=0.0, log=None):
        """Items are (table, symbol) events, 'swap', or ('swap', table, symbol) for both at once.

        log, when given, receives (bank, table, symbol) for every accepted event.
        """
        dut = self.dut
        index = 0
        holding = False
        while index < len(items):
            item = items[index]
            if not holding and rng is not None and rng.random() < gap:
                dut.hist_valid_i.value = 0
                dut.swap_i.value = 0
                await RisingEdge(dut.clk_i)
                continue
            swap = item == "swap" or (isinstance(item, tuple) and item[0] == "swap")
            event = None
            if isinstance(item, tuple):
                event = item[1:] if item[0] == "swap" else item
            dut.swap_i.value = 1 if swap and not holding else 0
            dut.hist_valid_i.value = 1 if event else 0
            if event:
                dut.hist_table_i.value = event[0]
                dut.hist_symbol_i.value = event[1]
            await ReadOnly()
            accepted = event is None or int(dut.hist_ready_o.value) == 1
            if event and accepted and log is not None:
                log.append((self.counting, event[0], event[1]))
            if swap and not holding:
                self.counting ^= 1
            holding = not accepted
            await RisingEdge(dut.clk_i)
            if accepted:
                index += 1
        dut.hist_valid_i.value = 0
        dut.swap_i.value = 0

    async def swap(self):
        await self.drive(["swap"])

    async def read_bank(self, pairs, clear=False):
        """Read counts of the held bank through the read port, one request per cycle."""
        dut = self.dut
        results = []
        index = 0
        waited = 0
        while len(results) < len(pairs):
            if index < len(pairs):
                dut.tb_rd_valid_i.value = 1
                dut.tb_rd_table_i.value = pairs[index][0]
                dut.tb_rd_symbol_i.value = pairs[index][1]
                dut.tb_rd_clear_i.value = 1 if clear else 0
            else:
                dut.tb_rd_valid_i.value = 0
            await ReadOnly()
            if index < len(pairs) and int(dut.rd_ready_o.value):
                index += 1
            if int(dut.rd_count_valid_o.value):
                results.append(int(dut.rd_count_o.value))
            await RisingEdge(dut.clk_i)
            waited += 1
            assert waited < 4 * len(pairs) + 50, "bank read did not finish"
        dut.tb_rd_valid_i.value = 0
        return results

    async def read_held(self, clear=False):
        pairs = [(t, s) for t in range(NUM_TABLES) for s in alphabet_of(t)]
        values = await self.read_bank(pairs, clear)
        held = [dict() for _ in range(NUM_TABLES)]
        for (table, symbol), value in zip(pairs, values):
            held[table][symbol] = value
        return held

    async def build(self):
        """Pulse start_i and collect every result write until done_o."""
        dut = self.dut
        dut.start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.start_i.value = 0
        cycles = 1
        result = BuildResult()
        while True:
            await ReadOnly()
            if int(dut.build_rd_valid_o.value):
                result.read(cycles, int(dut.build_rd_table_o.value))
            if int(dut.code_wr_valid_o.value):
                result.code(cycles, int(dut.code_wr_table_o.value), int(dut.code_wr_symbol_o.value),
                            int(dut.code_wr_code_o.value), int(dut.code_wr_len_o.value))
            if int(dut.dht_wr_valid_o.value):
                result.dht(int(dut.dht_wr_table_o.value), int(dut.dht_wr_index_o.value),
                           int(dut.dht_wr_data_o.value))
            if int(dut.done_o.value):
                break
            assert int(dut.busy_o.value) == 1, f"busy_o low in build cycle {cycles} before done_o"
            await RisingEdge(dut.clk_i)
            cycles += 1
            assert cycles < 4 * BUILD_LIMIT, "build did not finish"
        result.cycles = cycles
        dut._log.info("build took %d cycles", cycles)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.busy_o.value) == 0, "busy_o still high after done_o"
        await RisingEdge(dut.clk_i)
        return result


class BuildResult:
    def __init__(self):
        self.codes = [dict() for _ in range(NUM_TABLES)]
        self.order = [[] for _ in range(NUM_TABLES)]
        self.dht_bytes = [dict() for _ in range(NUM_TABLES)]
        self.dht_faults = []
        self.first_read = [None] * NUM_TABLES
        self.last_write = [None] * NUM_TABLES
        self.cycles = None

    def read(self, cycle, table):
        if self.first_read[table] is None:
            self.first_read[table] = cycle

    def code(self, cycle, table, symbol, code, length):
        assert symbol not in self.codes[table], f"table {table} symbol {symbol:#x} written twice"
        self.codes[table][symbol] = (code, length)
        self.order[table].append(symbol)
        self.last_write[table] = cycle

    def dht(self, table, index, data):
        if index in self.dht_bytes[table]:
            self.dht_faults.append(f"table {table} DHT index {index} written twice")
        self.dht_bytes[table][index] = data

    def spans(self):
        """Cycles per table, from the end of the previous table (or the start) to its last write."""
        spans = []
        previous = 0
        for table in range(NUM_TABLES):
            spans.append(self.last_write[table] - previous)
            previous = self.last_write[table]
        return spans


def weights_of(histogram, table):
    return {symbol: min(histogram[table].get(symbol, 0), COUNT_MAX) + 1
            for symbol in alphabet_of(table)}


def check_build(result, histogram, label):
    """Compare with the reference and run the independent checks; return per-table maxima."""
    assert not result.dht_faults, result.dht_faults
    expected = huff_ref.build_set([{s: min(c, COUNT_MAX) for s, c in h.items()} for h in histogram])
    longest = []
    for table in range(NUM_TABLES):
        name = f"{label} {TABLE_NAMES[table]}"
        alphabet = alphabet_of(table)
        ref = expected[table]
        codes = result.codes[table]
        assert result.order[table] == alphabet, f"{name}: symbols not written once each in order"
        lengths = {s: codes[s][1] for s in alphabet}
        values = {s: codes[s][0] for s in alphabet}
        for symbol in alphabet:
            assert lengths[symbol] == ref.lengths[symbol], (
                f"{name}: symbol {symbol:#x} length {lengths[symbol]}, model {ref.lengths[symbol]}")
            assert values[symbol] == ref.codes[symbol], (
                f"{name}: symbol {symbol:#x} code {values[symbol]:#x}, model {ref.codes[symbol]:#x}")
        dht = result.dht_bytes[table]
        bits = [dht.get(index) for index in range(16)]
        assert bits == ref.bits, f"{name}: BITS {bits}, model {ref.bits}"
        huffval = [dht.get(16 + p) for p in range(len(alphabet))]
        assert huffval == ref.huffval, f"{name}: HUFFVAL differs from the model"
        assert sorted(dht) == list(range(16 + len(alphabet))), f"{name}: stray DHT index"
        faults = huff_check.check_code_set(lengths, values, weights_of(histogram, table))
        assert not faults, f"{name}: " + "; ".join(faults)
        longest.append(max(lengths.values()))
    return longest


def fibonacci_counts(count):
    values = [1, 1]
    while len(values) < count:
        values.append(min(values[-1] + values[-2], COUNT_MAX))
    return values[:count]


async def bench_up(dut, watchdog_cycles=400_000, sweep=True):
    bench = HuffBench(dut)
    await bench.start()
    start_watchdog(dut.clk_i, watchdog_cycles)
    if sweep:
        await bench.sweep()
    return bench


async def preload_build_check(bench, histogram, label):
    bench.preload(histogram)
    await bench.swap()
    result = await bench.build()
    longest = check_build(result, histogram, label)
    held = await bench.read_held()
    for table in range(NUM_TABLES):
        assert all(value == 0 for value in held[table].values()), (
            f"{label}: held bank of {TABLE_NAMES[table]} not cleared by the build")
    return result, longest


@cocotb.test()
async def test_sweep_clears_both_banks(dut):
    """The sweep clears both banks from random initial contents and holds both ready outputs low."""
    bench = await bench_up(dut, sweep=False)
    # the simulator fills the rams with random values, so the sweep has something to clear
    dirty = sum(1 for bank in range(2) for table in range(NUM_TABLES)
                for symbol in alphabet_of(table) if bench.peek(bank, table, symbol))
    assert dirty > 100, f"only {dirty} counts start nonzero, the sweep is not exercised"
    await bench.sweep()
    for _ in range(2):
        held = await bench.read_held()
        for table in range(NUM_TABLES):
            nonzero = {s: v for s, v in held[table].items() if v}
            assert not nonzero, f"bank not cleared by the sweep: {TABLE_NAMES[table]} {nonzero}"
        await bench.swap()


@cocotb.test()
async def test_hist_hazards(dut):
    """Back-to-back and interleaved events on one symbol, swaps mid-stream, and saturation."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 7 + 1)
    items = []
    for table in range(NUM_TABLES):
        alphabet = alphabet_of(table)
        a, b, c = alphabet[0], alphabet[5], alphabet[-1]
        items += [(table, a)] * 20
        items += [(table, a), (table, b)] * 8
        items += [(table, a), (table, b), (table, c)] * 6
        items += [(table, a), (table, a), (table, b), (table, b)] * 5
    for _ in range(3000):
        table = rng.randrange(NUM_TABLES)
        alphabet = alphabet_of(table)
        items.append((table, alphabet[rng.randrange(min(4, len(alphabet)))]))
    # symbols outside the alphabets are dropped
    items += [(0, 12), (2, 15), (1, 0x0B), (3, 0x30), (4, 64), (4, 200)] * 3
    log = []
    await bench.drive(items, rng=None, log=log)
    gapped = [items[rng.randrange(len(items))] for _ in range(1500)]
    await bench.drive(gapped, rng=rng, gap=0.4, log=log)

    # swap in the middle of a burst, the event of the swap cycle counts into the old bank
    burst = [(1, 0x01)] * 6 + [("swap", 1, 0x01)] + [(1, 0x01)] * 6
    await bench.drive(burst, log=log)
    await bench.swap()

    # saturation, preload just below the limit then count past it
    bench.backdoor(bench.counting, 4, 7, COUNT_MAX - 2)
    await bench.drive([(4, 7)] * 5, log=log)
    expected = [[dict() for _ in range(NUM_TABLES)] for _ in range(2)]
    expected[bench.counting][4][7] = COUNT_MAX - 2
    for bank, table, symbol in log:
        if symbol in alphabet_of(table):
            counts = expected[bank][table]
            counts[symbol] = min(counts.get(symbol, 0) + 1, COUNT_MAX)

    for _ in range(2):
        await bench.swap()
        held = await bench.read_held(clear=True)
        bank = bench.counting ^ 1
        for table in range(NUM_TABLES):
            for symbol in alphabet_of(table):
                want = expected[bank][table].get(symbol, 0)
                got = held[table][symbol]
                assert got == want, (
                    f"bank {bank} {TABLE_NAMES[table]} symbol {symbol:#x}: count {got}, expected {want}")
        cleared = await bench.read_held()
        assert all(v == 0 for t in cleared for v in t.values()), "read with clear left a count"


@cocotb.test()
async def test_read_waits_for_events(dut):
    """A read right after a swap waits until the events counted before the swap are written."""
    bench = await bench_up(dut)
    dut.hist_valid_i.value = 1
    dut.hist_table_i.value = 3
    dut.hist_symbol_i.value = 0x11
    dut.swap_i.value = 0
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    dut.swap_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.swap_i.value = 0
    dut.hist_valid_i.value = 0
    bench.counting ^= 1
    await ReadOnly()
    assert int(dut.rd_ready_o.value) == 0, "rd_ready_o high while an event for the held bank is in flight"
    await RisingEdge(dut.clk_i)
    values = await bench.read_bank([(3, 0x11)])
    assert values == [3], f"count {values}, expected [3]"


@cocotb.test()
async def test_build_random(dut):
    """Random histograms on fixed seeds against the reference and the independent checks."""
    bench = await bench_up(dut, watchdog_cycles=600_000)
    rng = random.Random(SEED * 31 + 5)
    for trial in range(4):
        histogram = []
        for table in range(NUM_TABLES):
            kind = (trial + table) % 4
            counts = {}
            for symbol in alphabet_of(table):
                if kind == 0:
                    counts[symbol] = rng.randrange(1 << 24)
                elif kind == 1:
                    counts[symbol] = rng.choice([0, 0, 1, 2, rng.randrange(1 << 24)])
                elif kind == 2:
                    counts[symbol] = int(2 ** rng.uniform(0, 24)) - 1
                else:
                    counts[symbol] = rng.randrange(40)
            histogram.append(counts)
        await preload_build_check(bench, histogram, f"random {trial}")


@cocotb.test()
async def test_build_one_symbol(dut):
    """A histogram with one nonzero symbol per table."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 13 + 2)
    for count in (1, 1000, COUNT_MAX):
        histogram = []
        for table in range(NUM_TABLES):
            symbol = rng.choice(alphabet_of(table))
            histogram.append({symbol: count})
        await preload_build_check(bench, histogram, f"one symbol {count}")


@cocotb.test()
async def test_build_length_limited(dut):
    """Fibonacci counts skewed enough that an unlimited Huffman code would exceed 16 bits."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 17 + 3)
    histogram = []
    for table in range(NUM_TABLES):
        alphabet = list(alphabet_of(table))
        rng.shuffle(alphabet)
        histogram.append(dict(zip(alphabet, fibonacci_counts(len(alphabet)))))
    for table in (1, 3, 4):
        weights = [0] + list(weights_of(histogram, table).values())
        _, depth = huff_check.huffman_cost(weights)
        assert depth > 16, f"{TABLE_NAMES[table]}: case does not need limiting (depth {depth})"
    _, longest = await preload_build_check(bench, histogram, "fibonacci")
    for table in (1, 3, 4):
        assert longest[table] == 16, f"{TABLE_NAMES[table]}: longest code {longest[table]}"


@cocotb.test()
async def test_build_equal_counts(dut):
    """All counts equal: all zero, all one, and all saturated."""
    bench = await bench_up(dut)
    for count in (0, 1, COUNT_MAX):
        histogram = [{s: count for s in alphabet_of(t)} for t in range(NUM_TABLES)]
        await preload_build_check(bench, histogram, f"equal {count}")


@cocotb.test()
async def test_build_cycles(dut):
    """Build cycles of the five full tables, and five times the 163-leaf AC table, under 40,000."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 19 + 4)
    histogram = [{s: rng.randrange(1 << 24) for s in alphabet_of(t)} for t in range(NUM_TABLES)]
    result, _ = await preload_build_check(bench, histogram, "cycles")
    spans = result.spans()
    for table in range(NUM_TABLES):
        dut._log.info("table %s: %d cycles", TABLE_NAMES[table], spans[table])
    ac_span = max(spans[t] for t in AC_TABLES)
    five_full = 5 * ac_span
    met = record_metric("huff_build_cycles", result.cycles, "cycles", BUILD_LIMIT, "<")
    met_full = record_metric("huff_build_cycles_5x163", five_full, "cycles", BUILD_LIMIT, "<")
    assert met, f"build took {result.cycles} cycles"
    assert met_full, f"five 163-leaf tables would take {five_full} cycles"
    assert result.first_read[0] is not None and result.first_read[0] <= 4, "build read started late"


@cocotb.test()
async def test_build_from_events(dut):
    """Counts made by events, with the next frame's events arriving during the build."""
    bench = await bench_up(dut, watchdog_cycles=600_000)
    rng = random.Random(SEED * 23 + 6)
    frames = []
    for _ in range(2):
        items = []
        for _ in range(4000):
            table = rng.randrange(NUM_TABLES)
            alphabet = alphabet_of(table)
            items.append((table, alphabet[min(int(rng.expovariate(0.15)), len(alphabet) - 1)]))
        frames.append(items)

    log = []
    await bench.drive(frames[0], rng=rng, gap=0.1, log=log)
    await bench.swap()
    first = [dict() for _ in range(NUM_TABLES)]
    for _, table, symbol in log:
        first[table][symbol] = first[table].get(symbol, 0) + 1

    # frame 1 counts while frame 0 builds
    log = []
    build_task = cocotb.start_soon(bench.build())
    await RisingEdge(dut.clk_i)
    await bench.drive(frames[1], rng=rng, gap=0.5, log=log)
    result = await build_task
    check_build(result, first, "events frame 0")
    await bench.swap()
    second = [dict() for _ in range(NUM_TABLES)]
    for _, table, symbol in log:
        second[table][symbol] = second[table].get(symbol, 0) + 1
    result = await bench.build()
    check_build(result, second, "events frame 1")


@cocotb.test()
async def test_reset_mid_build(dut):
    """A reset in the middle of a build and of event traffic, then a sweep and a fresh build."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 29 + 7)
    histogram = [{s: rng.randrange(1 << 20) for s in alphabet_of(t)} for t in range(NUM_TABLES)]
    bench.preload(histogram)
    await bench.swap()
    items = [(t, rng.choice(alphabet_of(t))) for t in (rng.randrange(NUM_TABLES) for _ in range(20000))]
    events = cocotb.start_soon(bench.drive(items, rng=rng, gap=0.2))
    dut.start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.start_i.value = 0
    await ClockCycles(dut.clk_i, rng.randrange(500, 9000))
    events.cancel()
    await bench.reset()
    await ReadOnly()
    assert int(dut.busy_o.value) == 0, "busy_o high after reset"
    assert int(dut.hist_ready_o.value) == 0, "hist_ready_o high before the sweep"
    await RisingEdge(dut.clk_i)
    await bench.sweep()
    for _ in range(2):
        held = await bench.read_held()
        assert all(v == 0 for t in held for v in t.values()), "bank not cleared after reset"
        await bench.swap()
    histogram = [{s: rng.randrange(1 << 24) for s in alphabet_of(t)} for t in range(NUM_TABLES)]
    await preload_build_check(bench, histogram, "after reset")


@cocotb.test()
async def test_checker_finds_faults(dut):
    """The independent checks reject a suboptimal, a non-prefix-free and an all-ones code set."""
    bench = await bench_up(dut)
    rng = random.Random(SEED * 37 + 8)
    histogram = [{s: rng.randrange(1 << 16) for s in alphabet_of(t)} for t in range(NUM_TABLES)]
    result, _ = await preload_build_check(bench, histogram, "checker")
    codes = result.codes[1]
    weights = weights_of(histogram, 1)
    lengths = {s: codes[s][1] for s in codes}
    values = {s: codes[s][0] for s in codes}

    # exchange the codes of the heaviest symbol and of a symbol with a longer code
    heavy = max(weights, key=weights.get)
    light = next(s for s in sorted(weights, key=weights.get)
                 if lengths[s] > lengths[heavy] and weights[s] < weights[heavy])
    swapped_len = {**lengths, heavy: lengths[light], light: lengths[heavy]}
    swapped_code = {**values, heavy: values[light], light: values[heavy]}
    faults = huff_check.check_code_set(swapped_len, swapped_code, weights)
    assert any("optimum" in fault for fault in faults), f"suboptimal set passed: {faults}"

    # a code that is a prefix of another
    other = next(s for s in values if s != heavy and lengths[s] > lengths[heavy])
    prefixed = {**values, other: values[heavy] << (lengths[other] - lengths[heavy])}
    faults = huff_check.check_code_set(lengths, prefixed, weights)
    assert any("prefix" in fault for fault in faults), f"prefix clash passed: {faults}"

    # the free all-ones codeword taken by the longest code
    longest = max(lengths.values())
    last = max((s for s in lengths if lengths[s] == longest), key=lambda s: values[s])
    ones = {**values, last: (1 << longest) - 1}
    faults = huff_check.check_code_set(lengths, ones, weights)
    assert any("all-ones" in fault for fault in faults), f"all-ones code passed: {faults}"
