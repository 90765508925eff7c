"""Corner cases at the top level: reset edges, requests that meet, frame geometry and long stalls."""

import copy

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from venc_agents import CLOCK_NS, LossReport, cycles_now
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, regs, scaled_table
from test_venc_budget import admission_limit
from test_venc_errors import ErrorTest
from jv_model.records import Record, beat_stream, header_beat, short

FIRST_EDGE = regs.FIRST_TRANSFER_EDGE
# edges from the transfer or last beat to the EVENT bit, as the interface gives them
EVENT_DELAY = {"LOSS": 0, "AXI_ERR": 0, "FRAME_DONE": 2}
QT_ACCESS_CYCLES = 23
RESET_OUTPUTS = ["apb_pready", "apb_pslverr", "rec_tready", "bs_tvalid", "axi_awvalid", "axi_wvalid", "axi_bready",
                 "loss_ready", "irq"]
PROBE_SAMPLES = [0x40 * 0x01010101010101010101010101010101] * 4
SLVERR = 2


# hand-driven transfers at exact edges, numbered as cycles_now() counts them

async def at_edge(dut, edge):
    """Return just after rising edge number edge."""
    now = int(get_sim_time(unit="ns"))
    assert now <= edge * CLOCK_NS, f"the schedule missed edge {edge}, now at {now / CLOCK_NS}"
    while int(get_sim_time(unit="ns")) < edge * CLOCK_NS:
        await RisingEdge(dut.clk)


async def apb_transfer(dut, setup_edge, addr, write=False, data=0, strb=0xF):
    """One APB transfer whose setup phase is sampled at setup_edge; returns (completion edge, PRDATA, PSLVERR)."""
    await at_edge(dut, setup_edge - 1)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = strb
    dut.apb_pprot.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    while True:
        await RisingEdge(dut.clk)
        if dut.apb_pready.value == 1:
            break
    completed = cycles_now()
    result = (completed, int(dut.apb_prdata.value), int(dut.apb_pslverr.value))
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return result


async def offer(dut, edge, valid, ready, fields=()):
    """Raise a valid so that it is first sampled at edge, hold it until ready; returns the acceptance edge."""
    await at_edge(dut, edge - 1)
    for handle, value in fields:
        handle.value = value
    valid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if ready.value == 1:
            break
    accepted = cycles_now()
    valid.value = 0
    return accepted


def offer_record_beat(dut, edge, beat, last=False):
    return offer(dut, edge, dut.rec_tvalid, dut.rec_tready, [(dut.rec_tdata, beat), (dut.rec_tlast, int(last))])


def offer_loss(dut, edge, frame=0, slice_index=0, header=0):
    fields = [(dut.loss_frame, frame), (dut.loss_slice, slice_index), (dut.loss_header, header)]
    return offer(dut, edge, dut.loss_valid, dut.loss_ready, fields)


def offer_response(dut, edge, bresp=SLVERR, bid=0):
    return offer(dut, edge, dut.axi_bvalid, dut.axi_bready, [(dut.axi_bresp, bresp), (dut.axi_bid, bid)])


async def first_high(dut, signal, limit=40):
    """First edge, within limit edges, at which a signal is sampled high."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if signal.value == 1:
            return cycles_now()
    return None


class ModeSpec(FrameSpec):
    """A frame whose CTRL.MODE may be the link mode."""

    def __init__(self, *args, mode=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.mode = mode

    def desc(self):
        return dict(super().desc(), mode=self.mode)


class CornerTest(ErrorTest):
    def build_phase(self):
        super().build_phase()
        self.failures = []

    def soft_check(self, condition, text):
        """Record a failure and carry on, so one run reports every deviation."""
        if not condition:
            self.logger.error(text)
            self.failures.append(text)

    def final_check(self):
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    async def program_ctrl(self, spec):
        await self.program_frame(spec)
        if getattr(spec, "mode", 0):
            value = regs.ctrl(spec.mode, spec.chroma, spec.adapt, spec.qbank)
            await self.write_reg(regs.CTRL, value)
            assert await self.read_reg(regs.CTRL) == value, "CTRL does not hold MODE"

    async def soft_events(self, label):
        """check_events that records a mismatch and clears EVENT and the counters, so later cases still run."""
        try:
            return await self.check_events()
        except AssertionError as error:
            self.soft_check(False, f"{label}: {error}")
            event = await self.read_reg(regs.EVENT)
            await self.write_reg(regs.EVENT, event)
            for name in regs.EVENT_NAMES:
                await self.write_reg(regs.cnt_addr(name), 0)
            self.counts = {name: [0, 0] for name in regs.EVENT_NAMES}
            return event

    @staticmethod
    def banks(quality=75):
        """Annex K tables in bank 0 and scaled ones in bank 1; quality 50 would make the banks equal."""
        assert quality != 50
        return [[ANNEX_K_LUMA, ANNEX_K_CHROMA],
                [scaled_table(ANNEX_K_LUMA, quality), scaled_table(ANNEX_K_CHROMA, quality)]]

    async def coded_frame(self, spec, label, **model_kwargs):
        """Run one frame against the model and both decoders."""
        result, first = await self.run_frame(spec, label=label, **model_kwargs)
        if not result.rejected:
            self.check_stream(result, first, label)
        return result, first

    # reset

    async def assert_reset(self):
        """Pull rst_ni low between clock edges and check every output at once, before any edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ReadOnly()
        high = [name for name in RESET_OUTPUTS if int(getattr(dut, name).value) != 0]
        await FallingEdge(dut.clk)
        self.soft_check(not high, f"outputs not at their reset value in the cycle rst_ni fell: {high}")

    async def release_reset(self, at_once=False):
        """Release rst_ni between edges; returns the edge number before edge 1."""
        if not at_once:
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        return cycles_now()

    async def watch_reset_outputs(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            high = [name for name in RESET_OUTPUTS if int(getattr(self.dut, name).value) != 0]
            self.soft_check(not high, f"outputs not at their reset value during reset: {high}")
            if high:
                return

    def probe_model(self, chroma, sof=True):
        """The model after reset, given the probe record and the CTRL value that the shadow takes."""
        self.fresh_model()
        record = Record(0, 0, sof, [header_beat(0, 0, sof)] + PROBE_SAMPLES, len(PROBE_SAMPLES))
        if not sof:
            for name, count in self.encoder.discard_leading([record]).items():
                self.counts[name][0] += count
                self.counts[name][1] += count
            return None
        spec = FrameSpec(0, 0, chroma, rows_per_slice=0, records=[record])
        result = self.predict(spec)
        assert result.rejected, "the model accepts the probe frame"
        return result

    async def send_frame(self, spec, label):
        """Send a frame without writing any register, so it runs on what the registers already hold."""
        result = self.predict(spec)
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, label)
        self.rec.send_beats(beat_stream(spec.records))
        await self.finish_frame(result, first)
        if not result.rejected:
            self.check_stream(result, first, label)
        return result, first

    def finish_probe(self):
        self.rec.send_beats([(beat, index == len(PROBE_SAMPLES) - 1) for index, beat in enumerate(PROBE_SAMPLES)])


@pyuvm.test()
class FirstTransferEdges(CornerTest):
    """Every port's first transfer, offered from within reset or exactly at edge 259, and the frame-start shadow."""

    watchdog_cycles = 120_000

    async def body(self):
        dut = self.dut
        gray_bound = 0
        color_bound = 0

        # a CTRL write, a start-of-frame header, a loss report and an error response, first held from within reset,
        # then offered fresh at edge 259
        for shadowed in (True, False):
            label = "held over reset" if shadowed else "offered at edge 259"
            await self.assert_reset()
            self.scoreboard.flush()
            start = cycles_now() + 3
            await self.watch_reset_outputs(2)
            release_at = start + 4
            edge_of = {}
            tasks = {}
            if shadowed:
                tasks["apb"] = cocotb.start_soon(apb_transfer(dut, start, regs.CTRL, True, regs.ctrl(chroma=1)))
                tasks["rec"] = cocotb.start_soon(offer_record_beat(dut, start + 1, header_beat(0, 0, True)))
                tasks["loss"] = cocotb.start_soon(offer_loss(dut, start + 1, frame=3, slice_index=1))
                tasks["axi"] = cocotb.start_soon(offer_response(dut, start + 1))
            await at_edge(dut, release_at - 1)
            release = await self.release_reset()
            if not shadowed:
                # a fresh write whose second access cycle is edge 260, the frame-start cycle
                tasks["apb"] = cocotb.start_soon(apb_transfer(dut, release + FIRST_EDGE - 1, regs.CTRL, True,
                                                              regs.ctrl(chroma=1)))
                tasks["rec"] = cocotb.start_soon(offer_record_beat(dut, release + FIRST_EDGE, header_beat(0, 0, True)))
                tasks["loss"] = cocotb.start_soon(offer_loss(dut, release + FIRST_EDGE, frame=3, slice_index=1))
                tasks["axi"] = cocotb.start_soon(offer_response(dut, release + FIRST_EDGE))
            for port, task in tasks.items():
                value = await task
                edge_of[port] = (value[0] if port == "apb" else value) - release
            expected = {port: FIRST_EDGE for port in tasks}
            if not shadowed:
                expected["apb"] = FIRST_EDGE + 1
            self.logger.info(f"{label}: first transfers at edges {edge_of}")
            for port in expected:
                self.soft_check(edge_of[port] == expected[port],
                                f"{label}: first {port} transfer at edge {edge_of[port]}, expected {expected[port]}")

            # the header accepted at edge 259 starts its frame at edge 260, so the shadow holds CTRL only when the
            # write completed before that cycle
            self.finish_probe()
            await self.rec.idle()
            await ClockCycles(dut.clk, 40)
            result = self.probe_model(chroma=1 if shadowed else 0)
            self.counts["LOSS"][0] += 1
            self.counts["LOSS"][1] += 1
            self.counts["AXI_ERR"][0] += 1
            self.counts["AXI_ERR"][1] += 1
            bound = await self.read_reg(regs.FB_BOUND)
            self.soft_check(bound == result.fb_bound,
                            f"{label}: FB_BOUND {bound}, expected {result.fb_bound} of the "
                            f"{'4:2:0' if shadowed else 'grayscale'} descriptor that the shadow takes")
            if shadowed:
                color_bound = result.fb_bound
            else:
                gray_bound = result.fb_bound
            self.soft_check(await self.read_reg(regs.CTRL) == regs.ctrl(chroma=1), f"{label}: CTRL lost the write")
            self.soft_check(await self.read_reg(regs.FRAME_NUM) == 0, f"{label}: FRAME_NUM is not 0")
            event = await self.check_events()
            assert event & regs.event_mask("REJECT"), f"{label}: the probe frame was not rejected"
        assert gray_bound != color_bound, "the two descriptors give the same fallback bound, the check is void"

        # a read whose second access cycle is edge 259, then a record without sof at edge 260
        await self.assert_reset()
        self.scoreboard.flush()
        await self.watch_reset_outputs(3)
        release = await self.release_reset()
        read = cocotb.start_soon(apb_transfer(dut, release + FIRST_EDGE - 2, regs.STATUS))
        record = cocotb.start_soon(offer_record_beat(dut, release + FIRST_EDGE + 1, header_beat(0, 0, False)))
        completed, status, _ = await read
        accepted = await record
        self.soft_check(completed - release == FIRST_EDGE,
                        f"a read with its second access cycle at edge 259 completes at edge {completed - release}")
        self.soft_check(status & regs.STATUS_INIT_DONE, f"STATUS read at edge 259 is 0x{status:08x}, INIT_DONE low")
        self.soft_check(accepted - release == FIRST_EDGE + 1,
                        f"a header offered at edge 260 is accepted at edge {accepted - release}")
        self.finish_probe()
        await self.rec.idle()
        await ClockCycles(dut.clk, 20)
        self.probe_model(chroma=0, sof=False)
        await self.check_events()

        # quantization writes: one held over reset, one whose 23rd access cycle falls after edge 259
        for held, index, value in ((True, 0, 7), (False, 1, 9)):
            await self.assert_reset()
            self.scoreboard.flush()
            if held:
                start = cycles_now() + 2
                write = cocotb.start_soon(apb_transfer(dut, start, regs.qt_addr(1, 0, index), True, value))
                await at_edge(dut, start + 3)
                release = await self.release_reset()
                expected = FIRST_EDGE
            else:
                release = await self.release_reset()
                setup = FIRST_EDGE - 11
                write = cocotb.start_soon(apb_transfer(dut, release + setup, regs.qt_addr(1, 0, index), True, value))
                expected = setup + QT_ACCESS_CYCLES
            completed, _, error = await write
            edge = completed - release
            label = "QT write held over reset" if held else "QT write with its access phase from edge 249"
            self.logger.info(f"{label} completes at edge {edge} with PSLVERR={error}")
            self.soft_check(not error, f"{label} completed with PSLVERR")
            self.soft_check(edge == expected, f"{label} completes at edge {edge}, expected {expected}")
            self.fresh_model()
            self.qt[1][0][index] = value
            stored = await self.read_reg(regs.qt_addr(1, 0, index))
            self.soft_check(stored == value, f"{label}: the entry reads {stored}")

        # a clean frame on the entry written just after the sweep
        banks = [copy.deepcopy(self.qt[0]), [list(ANNEX_K_LUMA), list(ANNEX_K_CHROMA)]]
        banks[1][0][1] = 9
        await self.program_qt(banks)
        spec = FrameSpec(48, 32, 1, rows_per_slice=1, qbank=1, content="random", rng=self.np_rng, qtables=banks[1])
        self.bs.set_backpressure("random")
        result, first = await self.coded_frame(spec, "clean frame after the reset edges")
        self.soft_check(result.frame_num == 0 and (self.bs.packets[first].tuser >> 4) & 0xFFFF == 0,
                        "the first frame after reset is not frame 0")
        await self.check_events()
        self.final_check()


@pyuvm.test()
class ResetEveryPortMidFrame(CornerTest):
    """Reset in mid-frame with traffic on every port, then clean frames that match the model."""

    watchdog_cycles = 400_000

    async def traffic_reset(self, label, banks, pulse):
        dut = self.dut
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        spec = FrameSpec(64, 64, 1, rows_per_slice=2, adapt=1, qbank=1, content="random", rng=self.np_rng,
                         qtables=banks[1])
        await self.program_qt(banks)
        self.rec.set_gaps("random")
        self.bs.set_backpressure("random" if pulse else "none")
        await self.run_frame(spec, wait=False)

        # loss reports and error responses keep coming through the reset
        self.loss.send([LossReport(index & 0xFFFF, index % 9, index & 1) for index in range(20_000)])
        for index in range(200):
            self.axi.inject(bresp=SLVERR if index % 3 else 0, bid=index & 0xF)

        if pulse:
            # mid-slice, with the first slice already out
            await self.bs.wait_packets(len(self.bs.packets) + 2)
        else:
            # stall inside the header packet
            beats = 0
            while beats < 5:
                await RisingEdge(dut.clk)
                beats += int(dut.bs_tvalid.value == 1 and dut.bs_tready.value == 1)
            self.bs.set_backpressure("stop")
        await ClockCycles(dut.clk, 150)
        assert int(dut.irq.value) == 1, f"{label}: irq_o low before the reset, the check is void"
        assert dut.bs_tvalid.value == 1 or pulse, f"{label}: no output beat waiting at the reset"
        assert not self.rec.source.idle(), f"{label}: records had stopped before the reset"

        # side traffic that outlasts the reset, and a quantization write in its wait states, dropped by the master
        self.loss.send([LossReport(index & 0xFFFF, 1, 0) for index in range(2000)])
        for index in range(600):
            self.axi.inject(bresp=SLVERR if index % 3 else 0, bid=index & 0xF)
        setup = cycles_now() + 2
        write = cocotb.start_soon(apb_transfer(dut, setup, regs.qt_addr(1, 1, 9), True, 200))
        await at_edge(dut, setup + 6)
        assert dut.apb_pready.value == 0
        self.rec.clear()
        await self.assert_reset()
        write.cancel()
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        self.scoreboard.flush()
        if not pulse:
            await self.watch_reset_outputs(6)
        release = await self.release_reset(at_once=pulse)
        self.logger.info(f"{label}: reset released at cycle {release}")
        responses_before = len(self.axi.responses_accepted)
        reports_before = len(self.loss.accepted)

        # a status read held from release, then no transfer on any port before edge 259
        read = cocotb.start_soon(apb_transfer(dut, release + 2, regs.STATUS))
        early = []
        for _ in range(FIRST_EDGE - 1):
            await RisingEdge(dut.clk)
            for valid, ready in (("rec_tvalid", "rec_tready"), ("loss_valid", "loss_ready"),
                                 ("axi_bvalid", "axi_bready"), ("apb_penable", "apb_pready"),
                                 ("bs_tvalid", "bs_tready")):
                if int(getattr(dut, valid).value) == 1 and int(getattr(dut, ready).value) == 1:
                    early.append((ready, cycles_now() - release))
        self.soft_check(not early, f"{label}: transfers before edge 259: {early[:4]}")
        completed, status, _ = await read
        self.soft_check(completed - release == FIRST_EDGE,
                        f"{label}: status read held from release completes at edge {completed - release}")
        self.soft_check(status & regs.STATUS_INIT_DONE, f"{label}: STATUS 0x{status:08x} at edge 259")
        await ClockCycles(dut.clk, 5)
        reports = [cycle - release for cycle, _ in self.loss.accepted[reports_before:]]
        self.soft_check(reports and reports[0] == FIRST_EDGE,
                        f"{label}: first loss report after the reset at edge {reports[:1]}")
        responses = [cycle - release for cycle, _ in self.axi.responses_accepted[responses_before:]]
        self.soft_check(responses and responses[0] == FIRST_EDGE,
                        f"{label}: first write response after the reset at edge {responses[:1]}")

        # stop the side traffic and count what was accepted after the reset
        while len(self.loss.queue) > 2:
            self.loss.queue.pop()
        self.axi.stray.clear()
        await self.loss.idle()
        await ClockCycles(dut.clk, 10)
        accepted_reports = len(self.loss.accepted) - reports_before
        errors = sum(1 for _, (_, bresp) in self.axi.responses_accepted[responses_before:] if bresp != 0)
        self.fresh_model()
        self.counts["LOSS"] = [accepted_reports, accepted_reports]
        self.counts["AXI_ERR"] = [errors, errors]
        for addr, value in ((regs.CTRL, 0), (regs.IRQ_EN, 0), (regs.FRAME_NUM, 0), (regs.BUDGET, 0xFFFFFFFF),
                            (regs.SLICE_BYTES, 0), (regs.qt_addr(1, 1, 9), 1), (regs.qt_addr(1, 0, 0), 1)):
            seen = await self.read_reg(addr)
            self.soft_check(seen == value,
                            f"{label}: 0x{addr:03x} reads 0x{seen:x} after the reset, expected 0x{value:x}")
        await self.check_events()

    async def body(self):
        banks = self.banks(60)
        for label, pulse in (("reset inside the header packet", False), ("one-cycle reset pulse mid-slice", True)):
            await self.traffic_reset(label, banks, pulse)
            self.bs.set_backpressure("random")
            self.rec.set_gaps("none")
            for number, chroma in enumerate((1, 3)):
                await self.program_qt(banks)
                spec = FrameSpec(48, 32, chroma, rows_per_slice=1, adapt=1, qbank=number, content="random",
                                 rng=self.np_rng, qtables=banks[number])
                result, first = await self.coded_frame(spec, f"{label}, clean frame {number}")
                self.soft_check(result.frame_num == number, f"{label}: frame numbers do not restart at 0")
                await self.check_events()
        self.final_check()


@pyuvm.test()
class FrameStartWrites(CornerTest):
    """APB writes and loss reports that complete in the cycles around a frame start."""

    watchdog_cycles = 300_000

    async def frame_with_request(self, sent, coded, request, offset, label, loss_offset=None, loss_frame=None):
        """Accept the header beat of `sent` at edge h, so that its frame starts at h + 1, and complete the APB write
        `request` at h + 1 + offset. The model codes the frame as `coded`. Returns the model result and PSLVERR.
        """
        dut = self.dut
        await self.wait_quiet()
        await self.rec.idle()
        stream = beat_stream(sent.records)
        header = sent.records[0].beats[0]
        result = self.predict(coded)
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, label)
        addr, data = request
        cycles = QT_ACCESS_CYCLES if regs.QT_BASE <= addr <= regs.QT_END else 2
        header_edge = cycles_now() + cycles + 10
        start_edge = header_edge + 1
        write = cocotb.start_soon(apb_transfer(dut, start_edge + offset - cycles, addr, True, data))
        loss = None
        if loss_offset is not None:
            loss = cocotb.start_soon(offer_loss(dut, start_edge + loss_offset, frame=loss_frame, slice_index=0,
                                                header=1))
        accepted = await offer_record_beat(dut, header_edge, header, stream[0][1])
        assert accepted == header_edge, f"{label}: header accepted at {accepted}, offered at {header_edge}"
        self.rec.send_beats(stream[1:])
        completed, _, error = await write
        assert completed == start_edge + offset, \
            f"{label}: the write completed at {completed - start_edge:+d} from the frame start, planned {offset:+d}"
        if loss is not None:
            seen = await loss
            assert seen == start_edge + loss_offset, f"{label}: loss report accepted at {seen - start_edge:+d}"
            self.counts["LOSS"][0] += 1
            self.counts["LOSS"][1] += 1
        await self.finish_frame(result, first)
        if not result.rejected:
            self.check_stream(result, first, label)
        return result, error

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[list(table) for table in bank] for bank in self.banks(75)]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")

        def frame(qbank=0, budget=0xFFFFFFFF, chroma=1):
            return FrameSpec(32, 16, chroma, rows_per_slice=1, qbank=qbank, budget=budget, content="random",
                             rng=self.np_rng, qtables=banks[qbank])

        # CTRL.QBANK: the shadow takes a write of the acceptance cycle, not one of the start cycle
        for offset in (-1, 0):
            label = f"CTRL.QBANK write at frame start {offset:+d}"
            old = frame(qbank=0)
            await self.program_frame(old)
            new = FrameSpec(old.width, old.height, old.chroma, rows_per_slice=1, qbank=1, records=old.records)
            coded = new if offset < 0 else old
            # the loss report names the frame that starts, in the start cycle
            result, error = await self.frame_with_request(
                old, coded, (regs.CTRL, regs.ctrl(chroma=1, qbank=1)), offset, label,
                loss_offset=0, loss_frame=self.encoder.next_frame_num)
            self.soft_check(not error, f"{label}: PSLVERR")
            if offset == 0:
                # CTRL already holds QBANK 1 from the write
                await self.send_frame(frame(qbank=1), f"{label}, next frame")
            await self.check_events()

        # BUDGET: one below the admission limit rejects the frame only when it reaches the shadow
        for offset in (-1, 0):
            label = f"BUDGET write at frame start {offset:+d}"
            spec = frame(qbank=1)
            await self.program_frame(spec)
            limit = admission_limit(spec, self.dry_run(spec).fb_bound)
            tight = FrameSpec(spec.width, spec.height, spec.chroma, rows_per_slice=1, qbank=1, budget=limit - 1,
                              records=spec.records)
            result, error = await self.frame_with_request(spec, tight if offset < 0 else spec,
                                                          (regs.BUDGET, limit - 1), offset, label,
                                                          loss_offset=-1, loss_frame=self.encoder.next_frame_num - 1)
            self.soft_check(result.rejected == (offset < 0), f"{label}: the model's verdict is not the intended one")
            self.soft_check(not error, f"{label}: PSLVERR")
            event = await self.check_events()
            self.soft_check(bool(event & regs.event_mask("REJECT")) == (offset < 0),
                            f"{label}: EVENT 0x{event:03x}")
            if offset == 0:
                # BUDGET already holds the tight value from the write
                rejected = frame(qbank=1, budget=limit - 1)
                before = len(self.bs.packets)
                follow, _ = await self.send_frame(rejected, f"{label}, next frame")
                assert follow.rejected
                self.soft_check(len(self.bs.packets) == before, f"{label}: the next frame was not rejected")
                await self.check_events()
            await self.write_reg(regs.BUDGET, 0xFFFFFFFF)

        # QT: a write to the bank the frame shadows succeeds before the start cycle and fails from it on
        for offset, bank in ((-1, 0), (0, 0), (1, 0), (0, 1)):
            label = f"QT bank {bank} write at frame start {offset:+d}"
            spec = frame(qbank=0)
            await self.program_frame(spec)
            value = 3 + (banks[bank][0][1] % 50)
            success = bank == 1 or offset < 0
            if success:
                self.qt[bank][0][1] = value
                banks[bank][0][1] = value
            coded = FrameSpec(spec.width, spec.height, spec.chroma, rows_per_slice=1, qbank=0, records=spec.records)
            result, error = await self.frame_with_request(spec, coded, (regs.qt_addr(bank, 0, 1), value), offset,
                                                          label)
            self.soft_check(bool(error) != success, f"{label}: PSLVERR={error}, expected {int(not success)}")
            stored = await self.read_reg(regs.qt_addr(bank, 0, 1))
            self.soft_check(stored == self.qt[bank][0][1], f"{label}: the entry reads {stored}, "
                            f"expected {self.qt[bank][0][1]}")
            await self.check_events()
        self.final_check()


@pyuvm.test()
class EventClearCoincidence(CornerTest):
    """EVENT write-one-to-clear, counter clears and IRQ_EN masking in the cycles where events are set."""

    watchdog_cycles = 200_000

    async def clear_all(self):
        await self.write_reg(regs.EVENT, regs.EVENT_MASK)
        for name in ("LOSS", "AXI_ERR", "FRAME_DONE"):
            await self.write_reg(regs.cnt_addr(name), 0)
        self.counts = {name: [0, 0] for name in regs.EVENT_NAMES}

    async def side_events(self, cause, request=None, offset=0):
        """A loss report and an error response both accepted at edge cause, and an APB write at cause + offset."""
        dut = self.dut
        tasks = [cocotb.start_soon(offer_loss(dut, cause, frame=5)), cocotb.start_soon(offer_response(dut, cause))]
        write = None
        if request is not None:
            write = cocotb.start_soon(apb_transfer(dut, cause + offset - 2, request[0], True, request[1]))
        for task in tasks:
            assert await task == cause, "an event cause missed its edge"
        if write is not None:
            completed, _, _ = await write
            assert completed == cause + offset, f"the write completed at {completed - cause:+d}, planned {offset:+d}"
        await ClockCycles(dut.clk, 6)

    async def frame_done_at(self, cause, request=None, offset=0):
        """A one-MCU frame whose last output beat is accepted exactly at edge cause."""
        dut = self.dut
        spec = FrameSpec(8, 8, 0, rows_per_slice=1, content="random", rng=self.np_rng, qtables=self.banks()[0])
        await self.program_frame(spec)
        result = self.predict(spec)
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, "one-MCU frame")
        self.bs.set_backpressure("stop")
        self.rec.send_beats(beat_stream(spec.records))
        lasts = 0
        while True:
            await FallingEdge(dut.clk)
            if dut.bs_tvalid.value == 1 and dut.bs_tlast.value == 1 and lasts == len(result.packets) - 1:
                break
            if dut.bs_tvalid.value == 1:
                lasts += int(dut.bs_tlast.value)
                dut.bs_tready.value = 1
                await RisingEdge(dut.clk)
                dut.bs_tready.value = 0
        cause = max(cause, cycles_now() + 30)
        write = None
        if request is not None:
            write = cocotb.start_soon(apb_transfer(dut, cause + offset - 2, request[0], True, request[1]))
        await at_edge(dut, cause - 1)
        dut.bs_tready.value = 1
        await RisingEdge(dut.clk)
        assert dut.bs_tvalid.value == 1 and dut.bs_tlast.value == 1
        dut.bs_tready.value = 0
        if write is not None:
            completed, _, _ = await write
            assert completed == cause + offset
        await self.bs.wait_packets(first + len(result.packets))
        await ClockCycles(dut.clk, 6)
        return cause

    async def set_edge(self, name, make_cause):
        """Edge at which EVENT.name is set, from irq_o, which follows EVENT one cycle later."""
        dut = self.dut
        await self.write_reg(regs.IRQ_EN, regs.event_mask(name))
        await self.clear_all()
        watch = cocotb.start_soon(first_high(dut, dut.irq, limit=100_000))
        cause = await make_cause()
        seen = await watch
        assert seen is not None, f"irq_o never rose for {name}"
        await self.write_reg(regs.IRQ_EN, 0)
        await self.clear_all()
        return cause, seen - 2

    async def body(self):
        dut = self.dut
        await self.program_qt([self.banks()[0], self.banks()[0]])

        # irq_o follows IRQ_EN one cycle later
        await offer_loss(dut, cycles_now() + 3)
        setup = cycles_now() + 4
        watch = cocotb.start_soon(first_high(dut, dut.irq))
        completed, _, _ = await apb_transfer(dut, setup, regs.IRQ_EN, True, regs.event_mask("LOSS"))
        seen = await watch
        self.soft_check(seen == completed + 2, f"irq_o sampled high {seen - completed} edges after IRQ_EN's write")
        await self.write_reg(regs.IRQ_EN, 0)
        await self.clear_all()

        # the edge at which each event is set, against the documented delays
        causes = {
            "LOSS": lambda: offer_loss(dut, cycles_now() + 5),
            "AXI_ERR": lambda: offer_response(dut, cycles_now() + 5),
            "FRAME_DONE": lambda: self.frame_done_at(cycles_now() + 5),
        }
        delay = {}
        for name, make in causes.items():
            cause, edge = await self.set_edge(name, make)
            delay[name] = edge - cause
            self.logger.info(f"EVENT.{name} set {delay[name]} edges after its cause")
            self.soft_check(delay[name] == EVENT_DELAY[name],
                            f"EVENT.{name} is set {delay[name]} cycles after its cause, the interface gives "
                            f"{EVENT_DELAY[name]} (irq_o rose {delay[name] + 2} edges after the cause)")
        self.bs.set_backpressure("none")

        # loss and write error in the same cycle, EVENT cleared around their documented set cycle
        both = regs.event_mask("LOSS", "AXI_ERR")
        for offset in (-1, 0, 1):
            await self.clear_all()
            cause = cycles_now() + 10
            await self.side_events(cause, (regs.EVENT, regs.EVENT_MASK), EVENT_DELAY["LOSS"] + offset)
            event = await self.read_reg(regs.EVENT)
            expected = both if offset <= 0 else 0
            self.soft_check(event & both == expected,
                            f"EVENT write-one-to-clear {offset:+d} from the set cycle of LOSS and AXI_ERR leaves "
                            f"0x{event:03x}, expected 0x{expected:03x}")

        # the same, around the set cycle measured from irq_o, so the rule is checked whatever the latency
        for name in ("LOSS", "AXI_ERR"):
            for offset in (-1, 0, 1):
                await self.clear_all()
                cause = cycles_now() + 10
                await self.side_events(cause, (regs.EVENT, regs.event_mask(name)), delay[name] + offset)
                event = await self.read_reg(regs.EVENT)
                other = both & ~regs.event_mask(name)
                expected = (regs.event_mask(name) if offset <= 0 else 0) | other
                self.soft_check(event & both == expected,
                                f"clearing {name} {offset:+d} from its measured set cycle with the other event set "
                                f"in the same cycle leaves 0x{event:03x}, expected 0x{expected:03x}")
        for offset in (-1, 0, 1):
            await self.clear_all()
            cause = await self.frame_done_at(cycles_now() + 10, (regs.EVENT, regs.EVENT_MASK),
                                             delay["FRAME_DONE"] + offset)
            event = await self.read_reg(regs.EVENT)
            expected = regs.event_mask("FRAME_DONE") if offset <= 0 else 0
            self.soft_check(event & regs.event_mask("FRAME_DONE") == expected,
                            f"clearing FRAME_DONE {offset:+d} from its set cycle leaves 0x{event:03x}")

        # a counter cleared in the cycle its event is counted reads 1
        for name in ("LOSS", "AXI_ERR"):
            for offset in (-1, 0, 1, 3):
                await self.clear_all()
                cause = cycles_now() + 10
                await self.side_events(cause, (regs.cnt_addr(name), 0), delay[name] + offset)
                count = await self.read_reg(regs.cnt_addr(name))
                expected = 1 if offset <= 0 else 0
                self.soft_check(count == expected,
                                f"CNT_{name} cleared {offset:+d} from its event reads {count}, expected {expected}")
        await self.clear_all()

        # masking: the enabled event drives irq_o, the other stays pending without it
        await self.write_reg(regs.IRQ_EN, regs.event_mask("LOSS"))
        cause = cycles_now() + 10
        await self.side_events(cause)
        self.soft_check(int(dut.irq.value) == 1, "irq_o low with LOSS enabled and pending")
        await self.write_reg(regs.EVENT, regs.event_mask("LOSS"))
        await ClockCycles(dut.clk, 3)
        self.soft_check(int(dut.irq.value) == 0, "irq_o high with only the masked AXI_ERR pending")
        self.soft_check(await self.read_reg(regs.EVENT) & both == regs.event_mask("AXI_ERR"), "AXI_ERR was cleared")
        await self.write_reg(regs.IRQ_EN, both)
        await ClockCycles(dut.clk, 3)
        self.soft_check(int(dut.irq.value) == 1, "irq_o low after enabling the pending AXI_ERR")

        # new events in the cycle of the clear keep irq_o high throughout
        await self.clear_all()
        cause = cycles_now() + 10
        await self.side_events(cause)
        cause = cycles_now() + 10
        samples = []

        async def sample_irq():
            await at_edge(dut, cause - 4)
            for _ in range(16):
                await RisingEdge(dut.clk)
                samples.append(int(dut.irq.value))

        sampler = cocotb.start_soon(sample_irq())
        await self.side_events(cause, (regs.EVENT, both), delay["LOSS"])
        await sampler
        self.soft_check(all(samples), f"irq_o fell although LOSS and AXI_ERR were set again as they cleared: {samples}")
        await self.write_reg(regs.IRQ_EN, 0)
        await self.clear_all()
        self.final_check()


@pyuvm.test()
class SizeLimits(CornerTest):
    """Rejection for every size and slice reason, and the largest height at one MCU column."""

    watchdog_cycles = 400_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(80)
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        source = FrameSpec(24, 16, 0, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        cases = [
            ("width 4097", dict(width=4097, height=8, chroma=0, rows=1)),
            ("height 2177", dict(width=16, height=2177, chroma=1, rows=1)),
            ("width and height 8191", dict(width=8191, height=8191, chroma=0, rows=1)),
            ("width 0", dict(width=0, height=16, chroma=3, rows=1)),
            ("height 0", dict(width=16, height=0, chroma=2, rows=1)),
            ("slice rows 0", dict(width=16, height=16, chroma=0, rows=0)),
        ]
        for label, case in cases:
            records = copy.deepcopy(source.records[:3])
            spec = FrameSpec(case["width"], case["height"], case["chroma"], rows_per_slice=case["rows"],
                             records=records)
            await self.program_frame(spec)
            before = len(self.bs.packets)
            result, _ = await self.run_frame(spec, label=label)
            assert result.rejected, f"{label}: the model admits the frame"
            await ClockCycles(self.dut.clk, 200)
            self.soft_check(len(self.bs.packets) == before, f"{label}: a rejected frame emitted packets")
            status = await self.status()
            self.soft_check(not status & regs.STATUS_FRAME_OPEN, f"{label}: FRAME_OPEN after the verdict")
            self.soft_check(await self.read_reg(regs.FRAME_NUM) == result.frame_num, f"{label}: FRAME_NUM")
            bound = await self.read_reg(regs.FB_BOUND)
            self.soft_check(bound == result.fb_bound, f"{label}: FB_BOUND {bound}, model {result.fb_bound}")
            event = await self.soft_events(label)
            self.soft_check(event & regs.event_mask("REJECT"), f"{label}: EVENT.REJECT clear")

        # the largest height in one MCU column: one slice of every row, and short slices
        for chroma, width, height, rows, content in ((0, 8, 2176, 1023, "random"), (1, 16, 2176, 5, "smooth"),
                                                     (2, 9, 2176, 1023, "smooth")):
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, content=content, rng=self.np_rng,
                             qtables=banks[0])
            await self.coded_frame(spec, f"tallest {spec.label()}")
            await self.check_events()
        self.final_check()


@pyuvm.test()
class LinkModeRejected(CornerTest):
    """A link frame with a quantization entry below 2, or in a chroma format other than 4:2:0, is rejected."""

    watchdog_cycles = 200_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(80)
        self.bs.set_backpressure("random")
        for chroma, width, height, low_entry in ((1, 32, 16, True), (0, 16, 8, False)):
            tables = [list(table) for table in banks[0]]
            if low_entry:
                tables[1][9] = 1
            await self.program_qt([tables, banks[1]])
            # records of the frame's own shape, so that only the link-mode rules decide
            spec = ModeSpec(width, height, chroma, rows_per_slice=1, mode=regs.MODE_LINK, content="random",
                            rng=self.np_rng, qtables=tables)
            label = f"link mode {spec.label()}"
            await self.program_ctrl(spec)
            before = len(self.bs.packets)
            result, _ = await self.run_frame(spec, label=label)
            assert result.rejected, f"{label}: the model admits the frame"
            await ClockCycles(self.dut.clk, 200)
            self.soft_check(len(self.bs.packets) == before,
                            f"{label}: {len(self.bs.packets) - before} packets from a frame that must be rejected")
            await self.wait_quiet()
            self.soft_check(await self.read_reg(regs.FB_BOUND) == result.fb_bound, f"{label}: FB_BOUND")
            event = await self.soft_events(label)
            self.soft_check(event & regs.event_mask("REJECT"), f"{label}: EVENT.REJECT clear")

            # the next JPEG frame is coded as usual
            spec = FrameSpec(width, height, chroma, rows_per_slice=1, content="random", rng=self.np_rng,
                             qtables=tables)
            await self.coded_frame(spec, f"JPEG frame after {label}")
            await self.soft_events(f"JPEG frame after {label}")
        self.final_check()


@pyuvm.test()
class SmallAndNarrowFrames(CornerTest):
    """Single-sample frames, one MCU column of odd height, and sizes that are no multiple of the MCU."""

    watchdog_cycles = 500_000

    CASES = [
        (0, 1, 1, 1), (1, 1, 1, 1), (2, 1, 1, 1), (3, 1, 1, 1),
        (0, 5, 203, 3), (1, 9, 150, 3), (2, 13, 77, 4), (3, 3, 61, 1023),
        (1, 17, 1, 1), (2, 33, 1, 1), (3, 1001, 3, 1), (0, 15, 17, 2),
        (1, 31, 47, 2), (2, 17, 9, 1), (3, 9, 15, 1), (1, 2, 33, 1),
    ]

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(90)
        await self.program_qt(banks)
        for number, (chroma, width, height, rows) in enumerate(self.CASES):
            qbank = number & 1
            content = ("random", "smooth", "checker", "max")[number % 4]
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, qbank=qbank, adapt=number % 3 == 0,
                             content=content, rng=self.np_rng, qtables=banks[qbank])
            self.bs.set_backpressure(("random", "none", "bursty")[number % 3], seed=number)
            self.rec.set_gaps(("none", "random")[number % 2], seed=number)
            result, first = await self.coded_frame(spec, f"{spec.label()} {content}")
            columns, mcu_rows = spec.mcu_grid()
            assert len(result.packets) == 1 + len(spec.slices())
            self.logger.info(f"{spec.label()}: {columns} x {mcu_rows} MCUs, {len(result.packets) - 1} slices")
            event = await self.check_events()
            self.soft_check(not event & regs.event_mask("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC"),
                            f"{spec.label()}: record events {regs.event_names(event)}")
        self.final_check()


@pyuvm.test()
class RecordsCutInLastBlock(CornerTest):
    """TLAST inside the last block's samples and on the header beat, in every chroma format and frame position."""

    watchdog_cycles = 500_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(70)
        await self.program_qt(banks)
        self.rec.set_gaps("random")
        self.bs.set_backpressure("random")
        specs = []
        for chroma in (0, 1, 2, 3):
            width = {0: 24, 1: 48, 2: 48, 3: 24}[chroma]
            height = {0: 16, 1: 32, 2: 16, 3: 16}[chroma]
            for variant in range(2):
                spec = FrameSpec(width, height, chroma, rows_per_slice=1, content="random", rng=self.np_rng,
                                 qtables=banks[0])
                records = list(spec.records)
                header_only = len(records[0].beats) - 1

                def cut():
                    return self.rng.randint(1, 3)

                if variant == 0:
                    # header-only start-of-frame record, cuts mid-row, at the slice end and at the frame end
                    plan = {0: header_only, 1: cut(), 2: cut(), 3: header_only, 5: cut()}
                else:
                    # header-only records at the slice end and at the frame end, the next frame's sof right after
                    plan = {1: cut(), 2: header_only, 4: 3, 5: header_only}
                for index, drop in plan.items():
                    records[index] = short(records[index], drop)
                spec.records = records
                specs.append(spec)
        results, firsts = await self.run_stream(specs)
        for spec, result, first in zip(specs, results, firsts):
            label = f"cut records {spec.label()}"
            assert result.events["SHORT_REC"] >= 3, f"{label}: the model saw {result.events['SHORT_REC']} short records"
            self.check_stream(result, first, label)
            self.logger.info(f"{label}: {result.mcu_kinds.count('fill')} fill MCUs")
        event = await self.check_events()
        self.soft_check(event & regs.event_mask("SHORT_REC"), "EVENT.SHORT_REC clear")
        self.final_check()


def long_stalls(rng, lengths):
    """TREADY pattern: stretches of light random backpressure, each followed by a stall of thousands of cycles."""
    while True:
        for _ in range(rng.randint(400, 2500)):
            yield rng.random() < 0.3
        yield from [True] * rng.choice(lengths)


@pyuvm.test()
class LongOutputStalls(CornerTest):
    """TREADY low for thousands of cycles while records keep arriving: intake stops, nothing is lost."""

    watchdog_cycles = 1_500_000
    STALLS = [5000, 6000, 7500]
    QUIET = 2000

    async def monitor(self):
        """Record intake during each long stall, and stall counts."""
        dut = self.dut
        stall = 0
        accepted = []
        waiting = 0
        while True:
            await RisingEdge(dut.clk)
            ready = dut.bs_tready.value == 1
            if dut.rec_tvalid.value == 1 and dut.rec_tready.value == 1:
                accepted.append(cycles_now())
            if not ready:
                stall += 1
                waiting = waiting + 1 if dut.rec_tvalid.value == 1 else 0
                continue
            if stall >= min(self.STALLS):
                end = cycles_now() - 1
                late = [cycle for cycle in accepted if cycle > end - self.QUIET]
                self.stalls.append((end, stall, waiting >= self.QUIET, late))
            stall = 0
            waiting = 0
            accepted = accepted[-4:]

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(85)
        await self.program_qt(banks)
        self.stalls = []
        self.bs.sink.set_pause_generator(long_stalls(self.rng, self.STALLS))
        self.rec.set_gaps("none")
        beats_before = self.rec.accepted_beats
        watch = cocotb.start_soon(self.monitor())
        specs = [
            FrameSpec(64, 48, 1, rows_per_slice=2, adapt=1, content="random", rng=self.np_rng, qtables=banks[0]),
            FrameSpec(40, 32, 3, rows_per_slice=3, adapt=1, qbank=1, content="max", rng=self.np_rng,
                      qtables=banks[1]),
            FrameSpec(48, 16, 2, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0]),
        ]
        sent = sum(len(beat_stream(spec.records)) for spec in specs)
        results, firsts = await self.run_stream(specs)
        watch.cancel()
        self.bs.set_backpressure("none")
        for spec, result, first in zip(specs, results, firsts):
            self.check_stream(result, first, f"long stalls {spec.label()}")
        self.soft_check(self.rec.accepted_beats - beats_before == sent,
                        f"{self.rec.accepted_beats - beats_before} record beats accepted, {sent} sent")
        checked = [entry for entry in self.stalls if entry[2]]
        for end, length, _, late in checked:
            self.soft_check(not late, f"stall of {length} cycles ending at {end}: record beats accepted in its last "
                            f"{self.QUIET} cycles at {late[:3]}")
        self.logger.info(f"{len(self.stalls)} stalls of {min(self.STALLS)} cycles or more, {len(checked)} with "
                         f"records waiting throughout their last {self.QUIET} cycles")
        assert len(checked) >= 3, f"only {len(checked)} long stalls met waiting records, the check is weak"
        event = await self.check_events()
        self.soft_check(not event & regs.event_mask("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC",
                                                    "FALLBACK", "PARITY"),
                        f"error events after long stalls: {regs.event_names(event)}")
        self.final_check()


@pyuvm.test()
class SofWhileInFlight(CornerTest):
    """A start-of-frame header taken while the previous frame drains; its samples wait for the drain and the build."""

    watchdog_cycles = 600_000

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.rec_tvalid.value == 1 and dut.rec_tready.value == 1:
                self.beat_cycles.append(cycles_now())

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = self.banks(75)
        await self.program_qt(banks)
        self.beat_cycles = []
        self.rec.set_gaps("none")
        self.bs.set_backpressure("random")
        watch = cocotb.start_soon(self.monitor())
        specs = [
            FrameSpec(48, 32, 1, rows_per_slice=1, adapt=1, content="random", rng=self.np_rng, qtables=banks[0]),
            FrameSpec(32, 16, 2, rows_per_slice=1, adapt=0, content="random", rng=self.np_rng, qtables=banks[0]),
            FrameSpec(24, 24, 0, rows_per_slice=2, adapt=1, content="smooth", rng=self.np_rng, qtables=banks[0]),
            FrameSpec(16, 16, 3, rows_per_slice=1, adapt=0, content="random", rng=self.np_rng, qtables=banks[0]),
        ]
        results, firsts = await self.run_stream(specs)
        watch.cancel()
        build = await self.read_reg(regs.BUILD_CYCLES)
        assert build > 0, "BUILD_CYCLES is 0 after adaptive frames"
        offsets = []
        total = 0
        for spec in specs:
            offsets.append(total)
            total += len(beat_stream(spec.records))
        assert len(self.beat_cycles) == total, f"{len(self.beat_cycles)} beats accepted, {total} sent"
        for index in range(1, len(specs)):
            label = f"frame {index} ({specs[index].label()})"
            header = self.beat_cycles[offsets[index]]
            sample = self.beat_cycles[offsets[index] + 1]
            last_record = self.beat_cycles[offsets[index] - 1]
            left = self.bs.packets[firsts[index] - 1].last_cycle
            self.logger.info(f"{label}: header at {header}, previous frame left at {left}, first sample at {sample}")
            self.soft_check(header < left,
                            f"{label}: header taken at {header}, after the previous frame left at {left}")
            self.soft_check(sample > left, f"{label}: first sample beat at {sample}, before the previous frame "
                            f"left at {left}")
            if specs[index - 1].adapt:
                self.soft_check(sample > last_record + build,
                                f"{label}: first sample beat {sample - last_record} cycles after the previous "
                                f"frame's last record, within a build of {build} cycles")
        for spec, result, first in zip(specs, results, firsts):
            self.check_stream(result, first, f"in flight {spec.label()}")
        event = await self.check_events()
        self.soft_check(not event & regs.event_mask("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC"),
                        f"error events {regs.event_names(event)}")
        self.final_check()
