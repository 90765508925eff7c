"""Agents for the jv_venc ports: APB, record input, bitstream output, loss reports, AXI write."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from pyuvm import uvm_analysis_port, uvm_component

CLOCK_NS = 2
REC_BYTES = 16
BS_BYTES = 8


def cycles_now():
    return int(get_sim_time(unit="ns")) // CLOCK_NS


def value_of(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return int(value)


def pattern(kind, rng):
    """Endless valid/ready pause pattern: True pauses the port for one cycle."""
    if kind is None or kind == "none":
        while True:
            yield False
    elif kind == "random":
        while True:
            yield rng.random() < 0.35
    elif kind == "bursty":
        while True:
            yield from [False] * rng.randint(1, 40)
            yield from [True] * rng.randint(1, 25)
    elif kind == "toggle":
        while True:
            yield False
            yield True
    else:
        raise ValueError(f"unknown pause pattern {kind}")


@dataclass
class ApbTransfer:
    write: bool
    addr: int
    data: int
    strb: int
    slverr: bool
    cycle: int


class ApbAgent(uvm_component):
    """cocotbext-apb master plus a monitor of completed transfers."""

    def build_phase(self):
        self.dut = cocotb.top
        bus = Apb4Bus.from_prefix(self.dut, "apb")
        self.host = ApbMaster(bus, self.dut.clk, timeout_max=2000, seednum=1)
        self.host.return_int = True
        self.host.log.setLevel("WARNING")
        self.transfers = []

    def start_of_simulation_phase(self):
        self.monitor_task = cocotb.start_soon(self.monitor())

    async def monitor(self):
        bus = self.dut
        while True:
            if bus.apb_pready.value != 1:
                await RisingEdge(bus.apb_pready)
            await RisingEdge(bus.clk)
            if not (bus.apb_psel.value == 1 and bus.apb_penable.value == 1 and bus.apb_pready.value == 1):
                continue
            write = bool(bus.apb_pwrite.value)
            data = value_of(bus.apb_pwdata) if write else value_of(bus.apb_prdata)
            self.transfers.append(ApbTransfer(
                write, value_of(bus.apb_paddr), data, value_of(bus.apb_pstrb),
                bool(bus.apb_pslverr.value), cycles_now()))

    def restart(self):
        """Drop queued transfers and restart the host, used around a reset."""
        self.host.clear()
        self.host._restart()
        self.host.bus.psel.value = 0
        self.host.bus.penable.value = 0

    async def write(self, addr, data, strb=0xF, error=False):
        """Write and check PSLVERR; error=None accepts either response."""
        last = len(self.transfers)
        if error is None:
            self.host.pslverr_present = False
            try:
                await self.host.write(addr, data, strb=strb)
            finally:
                self.host.pslverr_present = True
        else:
            await self.host.write(addr, data, strb=strb, error_expected=error)
        return await self._last_transfer(last)

    async def read(self, addr, error=False):
        last = len(self.transfers)
        if error is None:
            self.host.pslverr_present = False
            try:
                value = await self.host.read(addr)
            finally:
                self.host.pslverr_present = True
        else:
            value = await self.host.read(addr, error_expected=error)
        await self._last_transfer(last)
        return value

    async def _last_transfer(self, before):
        # the host returns before the completing edge, which the monitor samples
        for _ in range(4):
            if len(self.transfers) > before:
                return self.transfers[-1]
            await RisingEdge(self.dut.clk)
        raise AssertionError("APB monitor saw no completed transfer")


class RecordAgent(uvm_component):
    """Record input driver on cocotbext-axi's AxiStreamSource, plus an acceptance monitor."""

    def build_phase(self):
        self.dut = cocotb.top
        bus = AxiStreamBus.from_prefix(self.dut, "rec")
        self.source = AxiStreamSource(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        self.source.log.setLevel("WARNING")
        self.rng = random.Random(1)
        self.accepted_last = []
        self.accepted_beats = 0
        self.sent_frames = 0

    def start_of_simulation_phase(self):
        self.monitor_task = cocotb.start_soon(self.monitor())

    def set_gaps(self, kind, seed=1):
        self.rng = random.Random(seed)
        if kind in (None, "none"):
            self.source.clear_pause_generator()
            self.source.pause = False
        else:
            self.source.set_pause_generator(pattern(kind, self.rng))

    async def monitor(self):
        dut = self.dut
        while True:
            if dut.rec_tvalid.value != 1:
                await RisingEdge(dut.rec_tvalid)
            await RisingEdge(dut.clk)
            if dut.rec_tvalid.value == 1 and dut.rec_tready.value == 1:
                self.accepted_beats += 1
                if dut.rec_tlast.value == 1:
                    self.accepted_last.append(cycles_now())

    def send_beats(self, beats_with_last):
        """Queue (beat, tlast) pairs as AXI-Stream frames split at TLAST."""
        current = bytearray()
        for beat, last in beats_with_last:
            current += beat.to_bytes(REC_BYTES, "little")
            if last:
                self.source.send_nowait(AxiStreamFrame(bytes(current)))
                self.sent_frames += 1
                current = bytearray()
        if current:
            raise ValueError("record stream ends without TLAST")

    async def idle(self):
        await self.source.wait()

    def clear(self):
        self.source.clear()


@dataclass
class Packet:
    tuser: int
    data: bytes
    first_cycle: int
    last_cycle: int
    beats: int


class BitstreamAgent(uvm_component):
    """Output sink on cocotbext-axi's AxiStreamSink, with TKEEP, TUSER and handshake rule checks."""

    def build_phase(self):
        self.dut = cocotb.top
        bus = AxiStreamBus.from_prefix(self.dut, "bs")
        self.sink = AxiStreamSink(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        self.ap = uvm_analysis_port("ap", self)
        self.violations = []
        self.packets = []
        self.packet_event = Event()

    def start_of_simulation_phase(self):
        self.collect_task = cocotb.start_soon(self.collect())
        self.rules_task = cocotb.start_soon(self.rules())

    def set_backpressure(self, kind, seed=2):
        if kind in (None, "none"):
            self.sink.clear_pause_generator()
            self.sink.pause = False
        elif kind == "stop":
            self.sink.clear_pause_generator()
            self.sink.pause = True
        else:
            self.sink.set_pause_generator(pattern(kind, random.Random(seed)))

    def violation(self, text):
        if len(self.violations) < 20:
            self.logger.error(text)
        self.violations.append(text)

    async def collect(self):
        while True:
            frame = await self.sink.recv(compact=False)
            beats = len(frame.tdata) // BS_BYTES
            keeps = [frame.tkeep[BS_BYTES * i:BS_BYTES * (i + 1)] for i in range(beats)]
            for index, keep in enumerate(keeps):
                word = sum(bit << lane for lane, bit in enumerate(keep))
                if index < beats - 1 and word != 0xFF:
                    self.violation(f"TKEEP 0x{word:02x} on beat {index} of {beats}, not the last")
                if index == beats - 1 and word not in (0x01, 0x03, 0x07, 0x0F, 0x1F, 0x3F, 0x7F, 0xFF):
                    self.violation(f"TKEEP 0x{word:02x} on the last beat is not contiguous from bit 0")
            users = set(frame.tuser)
            if len(users) != 1:
                self.violation(f"TUSER changes within a packet: {sorted(users)}")
            tuser = frame.tuser[0]
            if tuser >> 29:
                self.violation(f"TUSER reserved bits set: 0x{tuser:08x}")
            data = bytes(byte for byte, keep in zip(frame.tdata, frame.tkeep) if keep)
            first = int(get_time_from_sim_steps(frame.sim_time_start, "ns") // CLOCK_NS)
            last = int(get_time_from_sim_steps(frame.sim_time_end, "ns") // CLOCK_NS)
            packet = Packet(tuser, data, first, last, beats)
            self.packets.append(packet)
            self.ap.write(packet)
            self.packet_event.set()

    async def rules(self):
        """Valid held and payload stable until ready."""
        dut = self.dut
        held = None
        while True:
            if held is None and dut.bs_tvalid.value == 0:
                await RisingEdge(dut.bs_tvalid)
            await RisingEdge(dut.clk)
            valid = dut.bs_tvalid.value
            if dut.rst_n.value != 1:
                held = None
                continue
            if not valid.is_resolvable:
                self.violation("bs_tvalid is unknown")
                continue
            if held is not None:
                now = (value_of(dut.bs_tdata), value_of(dut.bs_tkeep), value_of(dut.bs_tlast), value_of(dut.bs_tuser))
                if valid != 1:
                    self.violation(f"bs_tvalid dropped before TREADY at cycle {cycles_now()}")
                elif now != held:
                    self.violation(f"bitstream payload changed while stalled at cycle {cycles_now()}")
            if valid == 1 and dut.bs_tready.value != 1:
                held = (value_of(dut.bs_tdata), value_of(dut.bs_tkeep), value_of(dut.bs_tlast), value_of(dut.bs_tuser))
            else:
                held = None

    async def wait_packets(self, count):
        while len(self.packets) < count:
            self.packet_event.clear()
            await self.packet_event.wait()

    def clear(self):
        self.sink.clear()


@dataclass
class LossReport:
    frame: int
    slice: int
    header: int


class LossAgent(uvm_component):
    """Valid/ready driver for loss reports with an acceptance count."""

    def build_phase(self):
        self.dut = cocotb.top
        self.queue = deque()
        self.accepted = []
        self.wake = Event()

    def start_of_simulation_phase(self):
        self.dut.loss_valid.value = 0
        self.dut.loss_frame.value = 0
        self.dut.loss_slice.value = 0
        self.dut.loss_header.value = 0
        self.task = cocotb.start_soon(self.drive())

    def send(self, reports):
        self.queue.extend(reports)
        self.wake.set()

    def clear(self):
        self.queue.clear()
        self.dut.loss_valid.value = 0

    async def drive(self):
        dut = self.dut
        while True:
            if not self.queue:
                self.wake.clear()
                await self.wake.wait()
                await RisingEdge(dut.clk)
            report = self.queue[0]
            dut.loss_valid.value = 1
            dut.loss_frame.value = report.frame
            dut.loss_slice.value = report.slice
            dut.loss_header.value = report.header
            await RisingEdge(dut.clk)
            # a clear() during the cycle empties the queue and drops valid, so nothing transferred then
            if dut.loss_valid.value == 1 and dut.loss_ready.value == 1 and dut.rst_n.value == 1 and self.queue:
                self.accepted.append((cycles_now(), self.queue.popleft()))
                if not self.queue:
                    dut.loss_valid.value = 0

    async def idle(self):
        while self.queue:
            await RisingEdge(self.dut.clk)


class AxiWriteResponder(uvm_component):
    """AXI4 write slave for the reference port: AW and W with random ready, a B per burst, stray B injection.

    In JPEG mode the master must stay idle, so every AW or W valid is also logged as a violation.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.rng = random.Random(3)
        self.violations = []
        self.bursts = deque()
        self.stray = deque()
        self.responses_accepted = []
        self.error_every = 0
        self.wake = Event()

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.axi_awready.value = 0
        dut.axi_wready.value = 0
        dut.axi_bvalid.value = 0
        dut.axi_bid.value = 0
        dut.axi_bresp.value = 0
        self.task = cocotb.start_soon(self.run())
        self.watch_tasks = [cocotb.start_soon(self.watch(dut.axi_awvalid)),
                            cocotb.start_soon(self.watch(dut.axi_wvalid))]

    def inject(self, bresp, bid=0):
        """Queue a B response that answers no request."""
        self.stray.append((bid, bresp))
        self.wake.set()

    async def watch(self, valid):
        while True:
            await RisingEdge(valid)
            self.wake.set()

    def busy(self):
        dut = self.dut
        return bool(self.stray or self.bursts or dut.axi_awvalid.value == 1 or dut.axi_wvalid.value == 1)

    async def run(self):
        dut = self.dut
        pending_b = None
        while True:
            if pending_b is None and not self.busy():
                dut.axi_bvalid.value = 0
                self.wake.clear()
                await self.wake.wait()
            dut.axi_awready.value = int(self.rng.random() < 0.7)
            dut.axi_wready.value = int(self.rng.random() < 0.7)
            if pending_b is None:
                if self.stray:
                    pending_b = self.stray.popleft()
                elif self.bursts and self.bursts[0][1] == 0:
                    bid, _ = self.bursts.popleft()
                    error = self.error_every and self.rng.randrange(self.error_every) == 0
                    pending_b = (bid, 2 if error else 0)
            dut.axi_bvalid.value = int(pending_b is not None)
            if pending_b is not None:
                dut.axi_bid.value = pending_b[0]
                dut.axi_bresp.value = pending_b[1]
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                pending_b = None
                self.bursts.clear()
                continue
            if dut.axi_awvalid.value == 1:
                self.violations.append(f"axi_awvalid high in JPEG mode at cycle {cycles_now()}")
                if dut.axi_awready.value == 1:
                    self.bursts.append([value_of(dut.axi_awid), value_of(dut.axi_awlen) + 1])
            if dut.axi_wvalid.value == 1:
                self.violations.append(f"axi_wvalid high in JPEG mode at cycle {cycles_now()}")
                if dut.axi_wready.value == 1:
                    for burst in self.bursts:
                        if burst[1]:
                            burst[1] -= 1
                            break
            if pending_b is not None and dut.axi_bvalid.value == 1 and dut.axi_bready.value == 1:
                self.responses_accepted.append((cycles_now(), pending_b))
                pending_b = None
