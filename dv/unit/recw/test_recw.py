import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamWrite, AxiWriteBus

import recw_ref as ref
from jv_tb import record_metric, start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))

SLOTS = 2
MAX_OUTSTANDING = 4
AWSIZE = 4
AWBURST_INCR = 1
OKAY, SLVERR, DECERR = 0, 2, 3
ALL_STROBES = (1 << ref.BEAT_BYTES) - 1

# a macroblock takes 300 to 450 cycles in the pipeline
MB_CYCLE_BUDGET = 450


def burst_pause_generator(rng, rate, longest):
    """Pauses that come in runs, so a channel is also held off for many cycles at a time."""
    while True:
        if rng.random() < rate:
            for _ in range(rng.randint(1, longest)):
                yield True
        else:
            yield False


def random_layout(rng, cols, rows):
    """A legal layout: stride of at least the MB columns, chroma plane clear of the luma plane."""
    stride = 256 * rng.randint(cols, cols + 6)
    chroma = stride * rows + 128 * rng.randint(0, 64)
    return ref.Layout(rng.getrandbits(32), rng.getrandbits(32), stride, chroma)


def full_range_layout(rng):
    """Any field values, so the address arithmetic is taken through its whole range and wraps."""
    stride = 256 * rng.choice([rng.getrandbits(24), (1 << 24) - 1, 1, rng.getrandbits(12)])
    chroma = 128 * rng.choice([rng.getrandbits(25), (1 << 25) - 1, 0])
    base0 = rng.choice([rng.getrandbits(32), 0xFFFF_FFFF, 0])
    base1 = rng.choice([rng.getrandbits(32), 0xFFFF_FF00])
    return ref.Layout(base0, base1, stride, chroma)


class Bench:
    """Drives the slot side as jv_md would and checks every channel against the reference."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.clock = dut.clk
        self.next_slot = 0
        self.presented = deque()
        self.image = {}
        self.monitor_task = None
        self.reset_cycles_seen = 0
        self.data_before_address = 0
        self.clear_counts()

    def clear_counts(self):
        self.commits = []
        self.expected = []
        self.aw_seen = 0
        self.w_seen = 0
        self.w_beat = 0
        self.w_burst = 0
        self.b_seen = 0
        self.b_errors = 0
        self.err_pulses = 0
        self.strays = 0
        self.stray_errors = 0
        self.lost_due = None
        self.lost_rows = []
        self.max_outstanding = 0
        self.aw_hold = None
        self.w_hold = None

    # slot side

    def idle_inputs(self):
        dut = self.dut
        dut.rs_wr_en.value = 0
        dut.rs_wr_slot.value = 0
        dut.rs_wr_beat.value = 0
        dut.rs_wr_data.value = 0
        dut.rs_commit_valid.value = 0
        dut.rs_commit_slot.value = 0
        dut.rs_commit_buffer.value = 0
        dut.rs_commit_mb_x.value = 0
        dut.rs_commit_mb_y.value = 0
        dut.rs_commit_last.value = 0

    def set_layout(self, layout):
        base0, base1, stride, chroma = layout.fields()
        self.dut.ref_base0.value = base0
        self.dut.ref_base1.value = base1
        self.dut.ref_stride.value = stride
        self.dut.ref_chroma.value = chroma

    async def wait_free(self, slot):
        while True:
            await ReadOnly()
            free = (int(self.dut.rs_free.value) >> slot) & 1
            await RisingEdge(self.clock)
            if free:
                return

    async def feed(self, mbs, gap=0.0, shuffle=False, first_free=False):
        """Write each MB into the next slot while it is free, then commit it; returns after the last commit."""
        dut = self.dut
        for index, mb in enumerate(mbs):
            slot = self.next_slot
            if not (first_free and index == 0):
                await self.wait_free(slot)
            beats = ref.record_beats(mb)
            order = list(range(ref.RECORD_BEATS))
            if shuffle:
                self.rng.shuffle(order)
            for beat in order:
                dut.rs_wr_en.value = 1
                dut.rs_wr_slot.value = slot
                dut.rs_wr_beat.value = beat
                dut.rs_wr_data.value = beats[beat]
                await RisingEdge(self.clock)
                dut.rs_wr_en.value = 0
                while self.rng.random() < gap:
                    await RisingEdge(self.clock)
            self.presented.append(mb)
            dut.rs_commit_valid.value = 1
            dut.rs_commit_slot.value = slot
            dut.rs_commit_buffer.value = mb.buffer
            dut.rs_commit_mb_x.value = mb.mb_x
            dut.rs_commit_mb_y.value = mb.mb_y
            dut.rs_commit_last.value = mb.last_in_frame
            while True:
                await ReadOnly()
                accepted = int(dut.rs_commit_ready.value)
                await RisingEdge(self.clock)
                if accepted:
                    break
            dut.rs_commit_valid.value = 0
            self.next_slot ^= 1

    # checks every cycle

    def expected_free(self):
        done = self.w_seen // ref.RECORD_BEATS
        busy = {index % SLOTS for index in range(done, len(self.commits))}
        return sum(1 << slot for slot in range(SLOTS) if slot not in busy)

    def expected_idle(self):
        count = len(self.commits)
        return self.w_seen == ref.RECORD_BEATS * count and self.b_seen == 2 * count

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.check_reset_outputs()
                self.reset_cycles_seen += 1
                self.presented.clear()
                self.clear_counts()
                continue
            self.check_cycle()

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("axi_awvalid", "axi_wvalid", "axi_bready", "rs_commit_ready", "ev_axi_err", "lost_valid"):
            value = getattr(dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} is {value} during reset"

    def check_cycle(self):
        dut = self.dut

        # state outputs against the handshakes of earlier cycles
        idle = int(dut.idle.value)
        assert idle == self.expected_idle(), (
            f"idle {idle} with {len(self.commits)} commits, {self.w_seen} beats, {self.b_seen} responses")
        free = int(dut.rs_free.value)
        assert free == self.expected_free(), f"rs_free {free:02b}, expected {self.expected_free():02b}"
        error_now = (int(dut.axi_bvalid.value) and int(dut.axi_bready.value)
                     and int(dut.axi_bresp.value) != OKAY)
        assert int(dut.ev_axi_err.value) == int(error_now), "error event not in the cycle of its response"
        if error_now:
            self.err_pulses += 1

        # lost rows, in the cycle after an error response that answers a burst
        lost = int(dut.lost_valid.value)
        if self.lost_due is None:
            assert not lost, "lost rows without an error response to a burst"
        else:
            rows = (int(dut.lost_first.value), int(dut.lost_last.value))
            assert lost and rows == (self.lost_due, self.lost_due), (
                f"lost {lost} rows {rows}, expected row {self.lost_due}")
            self.lost_rows.append(self.lost_due)
        self.lost_due = None

        # commits
        if int(dut.rs_commit_valid.value) and int(dut.rs_commit_ready.value):
            assert self.presented, "commit accepted that the slot driver did not present"
            mb = self.presented.popleft()
            assert int(dut.rs_commit_slot.value) == len(self.commits) % SLOTS
            self.commits.append(mb)
            self.expected.extend(ref.bursts(mb))

        # write address
        awvalid = int(dut.axi_awvalid.value)
        awready = int(dut.axi_awready.value)
        if awvalid:
            payload = tuple(int(getattr(dut, name).value) for name in
                            ("axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst", "axi_awid",
                             "axi_awcache", "axi_awprot"))
            if self.aw_hold is not None:
                assert payload == self.aw_hold, "AW payload changed while waiting for AWREADY"
        else:
            assert self.aw_hold is None, "AWVALID dropped before AWREADY"
        if awvalid and awready:
            assert self.aw_seen < len(self.expected), "burst issued beyond the committed MBs"
            burst = self.expected[self.aw_seen]
            addr, length, size, kind, awid, cache, prot = payload
            assert addr == burst.address, (
                f"burst {self.aw_seen}: address {addr:#012x}, expected {burst.address:#012x}")
            assert length == burst.length, f"burst {self.aw_seen}: AWLEN {length}"
            assert (size, kind, awid, cache, prot) == (AWSIZE, AWBURST_INCR, 0, 0, 0), (
                f"burst {self.aw_seen}: attributes {(size, kind, awid, cache, prot)}")
            self.aw_seen += 1
        self.aw_hold = payload if awvalid and not awready else None

        # write data
        wvalid = int(dut.axi_wvalid.value)
        wready = int(dut.axi_wready.value)
        if wvalid:
            payload = (int(dut.axi_wdata.value), int(dut.axi_wstrb.value), int(dut.axi_wlast.value))
            if self.w_hold is not None:
                assert payload == self.w_hold, "W payload changed while waiting for WREADY"
            if awvalid and not awready:
                self.data_before_address += 1
        else:
            assert self.w_hold is None, "WVALID dropped before WREADY"
        if wvalid and wready:
            assert self.w_burst < len(self.expected), "data beat beyond the committed MBs"
            burst = self.expected[self.w_burst]
            data, strobes, last = payload
            assert data == burst.beats[self.w_beat], (
                f"burst {self.w_burst} beat {self.w_beat}: data {data:#034x}, "
                f"expected {burst.beats[self.w_beat]:#034x}")
            assert strobes == ALL_STROBES, f"WSTRB {strobes:#x}"
            assert last == (self.w_beat == burst.length), (
                f"burst {self.w_burst} beat {self.w_beat}: WLAST {last}")
            self.w_seen += 1
            self.w_beat += 1
            if last:
                self.w_burst += 1
                self.w_beat = 0
        self.w_hold = payload if wvalid and not wready else None

        # write response
        if int(dut.axi_bvalid.value) and int(dut.axi_bready.value) and self.b_seen == self.aw_seen:
            # a response while no burst waits for one, only sent while nothing is presented
            assert not awvalid, "stray response while an address is presented"
            self.strays += 1
            self.stray_errors += int(int(dut.axi_bresp.value) != OKAY)
        elif int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
            resp = int(dut.axi_bresp.value)
            if resp != OKAY:
                self.b_errors += 1
                self.lost_due = self.commits[self.b_seen // 2].mb_y
            self.b_seen += 1

        outstanding = self.aw_seen - self.b_seen
        assert outstanding <= MAX_OUTSTANDING, f"{outstanding} bursts wait for their response"
        self.max_outstanding = max(self.max_outstanding, outstanding)

    # test flow

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        self.set_layout(ref.Layout(0, 0, 0, 0))
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.clock, 2, unit="ns").start())
        self.monitor_task = cocotb.start_soon(self.monitor())
        await ClockCycles(self.clock, 4)
        assert self.reset_cycles_seen > 0, "no cycle was checked in reset"
        dut.rst_n.value = 1
        await RisingEdge(self.clock)

    async def drain(self, limit=20000):
        """Wait until every committed MB has been written and answered, with idle_o high."""
        for _ in range(limit):
            await ReadOnly()
            if (not self.presented and int(self.dut.idle.value) and self.expected_idle()):
                await RisingEdge(self.clock)
                return
            await RisingEdge(self.clock)
        raise AssertionError(f"not drained after {limit} cycles: {len(self.commits)} commits, "
                             f"{self.aw_seen} bursts, {self.w_seen} beats, {self.b_seen} responses")

    def finish_checks(self):
        count = len(self.commits)
        assert self.aw_seen == 2 * count, f"{self.aw_seen} bursts for {count} MBs"
        assert self.w_seen == ref.RECORD_BEATS * count, f"{self.w_seen} beats for {count} MBs"
        assert self.b_seen == 2 * count, f"{self.b_seen} responses for {count} MBs"
        assert self.err_pulses == self.b_errors + self.stray_errors, (
            f"{self.err_pulses} error events for {self.b_errors + self.stray_errors} error responses")

    def place_all(self, mbs):
        for mb in mbs:
            ref.place(self.image, mb)

    def compare_memory(self, memory, image=None):
        image = self.image if image is None else image
        assert image, "empty reference image"
        mismatches = []
        for address, value in image.items():
            got = memory.read(address, 1)[0]
            if got != value:
                mismatches.append((address, got, value))
        assert not mismatches, (
            f"{len(mismatches)} bytes differ, first at {mismatches[0][0]:#012x}: "
            f"{mismatches[0][1]:#04x}, expected {mismatches[0][2]:#04x}")
        return len(image)


def make_ram(dut, rng, aw_rate, w_rate, b_rate, longest=1, with_reset=False):
    bus = AxiWriteBus.from_prefix(dut, "axi")
    reset = dut.rst_n if with_reset else None
    ram = AxiRamWrite(bus, dut.clk, reset, reset_active_level=False, size=1 << 40)
    ram.aw_channel.set_pause_generator(burst_pause_generator(rng, aw_rate, longest))
    ram.w_channel.set_pause_generator(burst_pause_generator(rng, w_rate, longest))
    ram.b_channel.set_pause_generator(burst_pause_generator(rng, b_rate, longest))
    return ram


def raster_frame(rng, layout, buffer, cols, rows):
    return [ref.random_macroblock(rng, buffer, x, y, layout, int(x == cols - 1 and y == rows - 1))
            for y in range(rows) for x in range(cols)]


class Responder:
    """A write slave with its own response table and switches that hold each channel off."""

    def __init__(self, dut, rng, responses, rate=0.8):
        self.dut = dut
        self.rng = rng
        self.responses = responses
        self.rate = rate
        self.aw_open = True
        self.w_open = True
        self.b_open = True
        self.image = {}
        self.clear()
        for name in ("axi_awready", "axi_wready", "axi_bvalid", "axi_bresp", "axi_bid"):
            getattr(dut, name).value = 0

    def clear(self):
        self.addresses = []
        self.data = []
        self.beats = []
        self.applied = 0
        self.b_sent = 0
        self.b_pending = False
        self.strays = []

    def apply(self):
        while self.applied < min(len(self.addresses), len(self.data)):
            address = self.addresses[self.applied]
            for index, beat in enumerate(self.data[self.applied]):
                for offset, value in enumerate(beat.to_bytes(ref.BEAT_BYTES, "little")):
                    self.image[(address + ref.BEAT_BYTES * index + offset) & ref.ADDRESS_MASK] = value
            self.applied += 1

    async def run(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.clear()
                dut.axi_awready.value = 0
                dut.axi_wready.value = 0
                dut.axi_bvalid.value = 0
                continue
            dut.axi_awready.value = int(self.aw_open and rng.random() < self.rate)
            dut.axi_wready.value = int(self.w_open and rng.random() < self.rate)
            if not self.b_pending:
                dut.axi_bvalid.value = 0
                complete = min(len(self.addresses), len(self.data))
                quiet = self.b_sent == len(self.addresses) and not int(dut.axi_awvalid.value)
                if self.strays and quiet:
                    # a response that answers no burst
                    self.b_pending = True
                    dut.axi_bvalid.value = 1
                    dut.axi_bresp.value = self.strays.pop()
                    self.b_sent -= 1
                elif self.b_open and self.b_sent < complete and rng.random() < self.rate:
                    self.b_pending = True
                    dut.axi_bvalid.value = 1
                    dut.axi_bresp.value = self.responses.get(self.b_sent, OKAY)
            await ReadOnly()
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.addresses.append(int(dut.axi_awaddr.value))
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                self.beats.append(int(dut.axi_wdata.value))
                if int(dut.axi_wlast.value):
                    self.data.append(self.beats)
                    self.beats = []
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self.b_sent += 1
                self.b_pending = False
            self.apply()


async def poll(bench, condition, limit):
    """Wait until a condition on the sampled cycle holds; fails after limit cycles."""
    for _ in range(limit):
        await ReadOnly()
        if condition():
            return
        await RisingEdge(bench.clock)
    raise AssertionError(f"condition not reached within {limit} cycles")


async def hold(bench, cycles, check):
    """Run for a number of cycles and apply a check to every sampled cycle."""
    for _ in range(cycles):
        await ReadOnly()
        check()
        await RisingEdge(bench.clock)


@cocotb.test()
async def test_frames_with_backpressure(dut):
    """Raster frames into both buffers with random layouts, every channel paused at random."""
    rng = random.Random(SEED * 1009 + 1)
    bench = Bench(dut, rng)
    ram = make_ram(dut, rng, aw_rate=0.3, w_rate=0.3, b_rate=0.3, longest=12)
    await bench.start()
    start_watchdog(dut.clk, 200000)

    total = 0
    for frame in range(8):
        cols, rows = rng.randint(1, 6), rng.randint(1, 4)
        layout = random_layout(rng, cols, rows)
        bench.set_layout(layout)
        mbs = raster_frame(rng, layout, frame % 2, cols, rows)
        await bench.feed(mbs, gap=rng.choice([0.0, 0.3, 0.9]), shuffle=frame % 3 == 2)
        await bench.drain()
        bench.place_all(mbs)
        total += len(mbs)
    bench.finish_checks()
    checked = bench.compare_memory(ram)
    dut._log.info("%d MBs, %d bytes compared, %d bursts, up to %d waiting for their response", total,
                  checked, bench.aw_seen, bench.max_outstanding)


@cocotb.test()
async def test_full_range_addresses(dut):
    """MBs anywhere, with every layout field over its whole range, so addresses also wrap at 40 bits."""
    rng = random.Random(SEED * 1009 + 2)
    bench = Bench(dut, rng)
    ram = make_ram(dut, rng, aw_rate=0.2, w_rate=0.2, b_rate=0.2, longest=4)
    await bench.start()
    start_watchdog(dut.clk, 200000)

    corners = [(0, 0), (1023, 1023), (0, 1023), (1023, 0), (1, 512), (511, 1)]
    for group in range(10):
        layout = full_range_layout(rng)
        bench.set_layout(layout)
        positions = [(rng.randrange(1024), rng.randrange(1024)) for _ in range(4)]
        if group < 2:
            positions += corners
        mbs = [ref.random_macroblock(rng, rng.randrange(2), x, y, layout) for x, y in positions]
        await bench.feed(mbs, gap=0.1)
        await bench.drain()
        bench.place_all(mbs)
    bench.finish_checks()
    bench.compare_memory(ram)


@cocotb.test()
async def test_throughput(dut):
    """Back-to-back MBs without backpressure; the unit must keep up with the pipeline's MB rate."""
    rng = random.Random(SEED * 1009 + 3)
    bench = Bench(dut, rng)
    ram = make_ram(dut, rng, aw_rate=0.0, w_rate=0.0, b_rate=0.0)
    await bench.start()
    start_watchdog(dut.clk, 100000)

    cols, rows = 8, 4
    layout = random_layout(rng, cols, rows)
    bench.set_layout(layout)
    mbs = raster_frame(rng, layout, 1, cols, rows)
    start = get_sim_time(unit="ns")
    await bench.feed(mbs)
    await bench.drain()
    cycles = (get_sim_time(unit="ns") - start) / 2
    bench.place_all(mbs)
    bench.finish_checks()
    bench.compare_memory(ram)
    per_mb = cycles / len(mbs)
    met = record_metric("recw_cycles_per_mb", round(per_mb, 1), "cycles", MB_CYCLE_BUDGET, "<=")
    assert met, f"{per_mb:.1f} cycles per MB"


@cocotb.test()
async def test_errors_and_stalls(dut):
    """SLVERR and DECERR on chosen bursts, and each channel held off for a long time in turn."""
    rng = random.Random(SEED * 1009 + 4)
    bench = Bench(dut, rng)
    errors = {1: SLVERR, 6: DECERR, 11: SLVERR, 12: DECERR, 30: SLVERR, 45: DECERR}
    responder = Responder(dut, rng, errors)
    await bench.start()
    cocotb.start_soon(responder.run())
    start_watchdog(dut.clk, 100000)
    stall = 600

    cols, rows = 8, 4
    layout = random_layout(rng, cols, rows)
    bench.set_layout(layout)
    mbs = raster_frame(rng, layout, 0, cols, rows)
    queue = deque(mbs)

    def take(count):
        return [queue.popleft() for _ in range(count)]

    # address channel held: no address taken, the data of the presented burst still offered
    responder.aw_open = False
    feeder = cocotb.start_soon(bench.feed(take(3)))

    def aw_held():
        assert bench.aw_seen == 0, "address taken while AWREADY is low"

    await hold(bench, stall, aw_held)
    await ReadOnly()
    assert len(bench.commits) == 2 and int(dut.rs_free.value) == 0, "both slots should be held"
    assert not int(dut.idle.value)
    assert bench.data_before_address > 0, "no data offered while the address waited"
    await RisingEdge(dut.clk)
    responder.aw_open = True
    await feeder
    await bench.drain()

    # data channel held: addresses run ahead up to the outstanding limit
    responder.w_open = False
    beats_before, commits_before = bench.w_seen, len(bench.commits)
    feeder = cocotb.start_soon(bench.feed(take(4)))

    def w_held():
        assert bench.w_seen == beats_before, "data taken while WREADY is low"

    await hold(bench, stall, w_held)
    await ReadOnly()
    assert len(bench.commits) - commits_before == 2
    assert bench.aw_seen - bench.b_seen == MAX_OUTSTANDING, (
        f"{bench.aw_seen - bench.b_seen} addresses issued ahead of the held data")
    await RisingEdge(dut.clk)
    responder.w_open = True
    await feeder
    await bench.drain()

    # response channel held: data still flows, slots are freed on their last beat
    responder.b_open = False
    beats_before, commits_before, responses_before = bench.w_seen, len(bench.commits), bench.b_seen

    def b_held():
        assert bench.b_seen == responses_before, "response taken while held"

    feeder = cocotb.start_soon(bench.feed(take(4)))
    await hold(bench, stall, b_held)
    await ReadOnly()
    assert bench.aw_seen - bench.b_seen == MAX_OUTSTANDING
    assert bench.w_seen - beats_before >= 2 * ref.RECORD_BEATS
    assert len(bench.commits) - commits_before == 4, "slots were not freed before their responses"
    assert not int(dut.idle.value)
    await RisingEdge(dut.clk)
    responder.b_open = True
    await feeder
    await bench.drain()

    # the rest at random rates
    responder.rate = 0.5
    await bench.feed(take(len(queue)), gap=0.2)
    await bench.drain()

    bench.finish_checks()
    assert bench.b_errors == len(errors), f"{bench.b_errors} error responses sent"
    assert bench.err_pulses == len(errors), f"{bench.err_pulses} error events"
    bench.place_all(mbs)
    mismatched = [address for address, value in bench.image.items() if responder.image.get(address) != value]
    assert not mismatched, f"{len(mismatched)} bytes differ, first at {mismatched[0]:#012x}"


@cocotb.test()
async def test_lost_rows(dut):
    """Error responses give the row of their burst's tile on lost_o, responses to no burst give none."""
    rng = random.Random(SEED * 1009 + 6)
    bench = Bench(dut, rng)
    mbs_per_round = 6
    # bursts answered with an error: single ones, two in a row, luma and chroma, first and last
    errors = {0: SLVERR, 3: DECERR, 4: SLVERR, 5: SLVERR, 11: DECERR, 14: SLVERR, 23: DECERR}
    responder = Responder(dut, rng, errors, rate=0.6)
    await bench.start()
    cocotb.start_soon(responder.run())
    start_watchdog(dut.clk, 100000)

    layout = full_range_layout(rng)
    bench.set_layout(layout)
    rows = [0, 1023, 135, 1, 512, 67]
    mbs = []
    for round_index in range(2):
        group = [ref.random_macroblock(rng, round_index, rng.randrange(1024), rows[(i + round_index) % 6], layout)
                 for i in range(mbs_per_round)]
        mbs += group
        await bench.feed(group, gap=0.2)
        await bench.drain()
        # responses that answer no burst, while nothing is presented
        strays_before, errors_before = bench.strays, bench.err_pulses
        responder.strays = [SLVERR, OKAY, DECERR]
        await poll(bench, lambda: bench.strays - strays_before == 3, 2000)
        await ClockCycles(dut.clk, 3)
        assert bench.err_pulses - errors_before == 2, "error events of the stray responses"

    bench.finish_checks()
    expected = [mbs[index // 2].mb_y for index in sorted(errors)]
    assert bench.lost_rows == expected, f"lost rows {bench.lost_rows}, expected {expected}"
    assert bench.err_pulses == len(errors) + 4, f"{bench.err_pulses} error events"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset inside a data burst, while an address waits and while responses are due, then traffic at once."""
    rng = random.Random(SEED * 1009 + 5)
    bench = Bench(dut, rng)
    ram = make_ram(dut, rng, aw_rate=0.4, w_rate=0.3, b_rate=0.5, longest=8, with_reset=True)
    await bench.start()
    start_watchdog(dut.clk, 200000)

    triggers = {
        "data burst": lambda: int(dut.axi_wvalid.value) and bench.w_beat > 0,
        "address waiting": lambda: int(dut.axi_awvalid.value) and not int(dut.axi_awready.value),
        "responses due": lambda: bench.aw_seen - bench.b_seen >= 3,
    }
    cols, rows = 4, 3
    for number, (name, trigger) in enumerate(triggers.items()):
        # traffic that the reset cuts
        layout = random_layout(rng, cols, rows)
        layout = ref.Layout((4 * number) << 24, (4 * number + 1) << 24, layout.stride, layout.chroma)
        bench.set_layout(layout)
        feeder = cocotb.start_soon(bench.feed(raster_frame(rng, layout, number % 2, cols, rows), gap=0.2))
        await RisingEdge(dut.clk)
        await poll(bench, trigger, 5000)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        feeder.cancel()
        bench.idle_inputs()
        bench.next_slot = 0
        await ClockCycles(dut.clk, rng.randint(2, 5))

        # traffic from the first cycle after reset, into a separate region
        layout = random_layout(rng, cols, rows)
        layout = ref.Layout((4 * number + 2) << 24, (4 * number + 3) << 24, layout.stride, layout.chroma)
        bench.set_layout(layout)
        mbs = raster_frame(rng, layout, rng.randrange(2), cols, rows)
        dut.rst_n.value = 1
        feeder = cocotb.start_soon(bench.feed(mbs, gap=0.1, first_free=True))
        await feeder
        await bench.drain()
        bench.finish_checks()
        image = {}
        for mb in mbs:
            ref.place(image, mb)
        bench.compare_memory(ram, image)
        dut._log.info("reset with %s: %d MBs after reset checked", name, len(mbs))
