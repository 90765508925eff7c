"""Reset in mid-traffic and the first transfer after reset (interface manual, section "Reset")."""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, VencTest, regs, scaled_table
from jv_model.records import Record, header_beat, short

RESET_OUTPUTS = ["apb_pready", "apb_pslverr", "rec_tready", "bs_tvalid", "axi_awvalid", "axi_wvalid",
                 "loss_ready", "irq"]
PROBE_SAMPLES = [0x80 * 0x01010101010101010101010101010101] * 4


class ResetTest(VencTest):
    def build_phase(self):
        super().build_phase()
        self.edge_failures = []

    def check_phase(self):
        super().check_phase()
        assert not self.edge_failures, \
            f"{len(self.edge_failures)} wrong first transfers, first: {self.edge_failures[0]}"

    async def reset_and_probe(self, label, apb_addr=regs.ID, sof=True):
        """Reset, present a transfer on every port from reset release and check edge 259.

        The record probe is a grayscale record. With sof set the registers are at their reset values, so
        its frame is rejected for its size of 0; without sof it comes before any frame and is discarded.
        A wrong first edge is collected in self.edge_failures, so the rest of the test still runs.
        """
        dut = self.dut
        self.scoreboard.flush()
        self.apb.restart()
        self.rec.clear()
        self.loss.clear()
        self.bs.set_backpressure("none")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        for name in RESET_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{label}: {name} not low in reset"

        # setup phase in reset, then the access phase is held
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = apb_addr
        await FallingEdge(dut.clk)
        probe = header_beat(0, 0, sof)
        first = {}
        edge = 0
        releasing = True
        while len(first) < 3:
            dut.apb_psel.value = int("apb" not in first)
            dut.apb_penable.value = int("apb" not in first)
            dut.rec_tvalid.value = int("rec" not in first)
            dut.rec_tdata.value = probe
            dut.rec_tlast.value = 0
            dut.loss_valid.value = int("loss" not in first)
            dut.loss_frame.value = 0x1234
            dut.loss_slice.value = 7
            dut.loss_header.value = 0
            dut.bs_tready.value = 1
            if releasing:
                dut.rst_n.value = 1
                releasing = False
            await RisingEdge(dut.clk)
            edge += 1
            if "apb" not in first and dut.apb_pready.value == 1:
                first["apb"] = edge
                value = int(dut.apb_prdata.value)
                if apb_addr == regs.ID:
                    assert value == regs.ID_VALUE, f"{label}: ID read 0x{value:08x} at the first completion"
                elif not value & regs.STATUS_INIT_DONE:
                    failure = f"{label}: STATUS read 0x{value:08x} at the first completion, INIT_DONE low"
                    self.logger.error(failure)
                    self.edge_failures.append(failure)
                assert dut.apb_pslverr.value == 0
            if "rec" not in first and dut.rec_tready.value == 1:
                first["rec"] = edge
            if "loss" not in first and dut.loss_ready.value == 1:
                first["loss"] = edge
            assert edge < regs.FIRST_TRANSFER_EDGE + 50, f"{label}: no completion by edge {edge}: {first}"
            await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.rec_tvalid.value = 0
        dut.loss_valid.value = 0
        for port, number in first.items():
            if number != regs.FIRST_TRANSFER_EDGE:
                failure = f"{label}: first {port} transfer completes at edge {number}, expected {regs.FIRST_TRANSFER_EDGE}"
                self.logger.error(failure)
                self.edge_failures.append(failure)

        # the probe record is finished by the agent and its frame is rejected
        self.fresh_model()
        self.rec.send_beats([(beat, index == len(PROBE_SAMPLES) - 1) for index, beat in enumerate(PROBE_SAMPLES)])
        await self.rec.idle()
        record = Record(0, 0, sof, [probe] + PROBE_SAMPLES, len(PROBE_SAMPLES))
        if sof:
            spec = FrameSpec(0, 0, 0, rows_per_slice=0, budget=0xFFFFFFFF, records=[record])
            result = self.predict(spec)
            assert result.rejected, "the model accepts the probe frame"
        else:
            for name, count in self.encoder.discard_leading([record]).items():
                self.counts[name][0] += count
                self.counts[name][1] += count
        self.counts["LOSS"][0] += 1
        self.counts["LOSS"][1] += 1
        await ClockCycles(dut.clk, 20)

    async def clean_frame(self, label, banks, chroma=1, adapt=0):
        """A frame on bank 1, because the rejected probe frame may hold bank 0 until the next frame starts."""
        await self.program_qt([self.qt[0], banks[1]])
        spec = FrameSpec(48, 32, chroma, rows_per_slice=1, adapt=adapt, qbank=1, content="random",
                         rng=self.np_rng, qtables=banks[1])
        self.bs.set_backpressure("random")
        result, first = await self.run_frame(spec, label=label)
        await self.check_events()
        return result


@pyuvm.test()
class ResetFirstAccess(ResetTest):
    """Every port's first transfer after reset completes at edge 259, then a clean frame."""

    watchdog_cycles = 200_000

    async def body(self):
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.reset_and_probe("reset with an ID read")
        await self.reset_and_probe("reset with a STATUS read", apb_addr=regs.STATUS)
        await self.check_events()
        await self.reset_and_probe("reset with a record before any frame", sof=False)
        await self.check_events()
        for bank in range(2):
            for table in range(2):
                assert await self.read_reg(regs.qt_addr(bank, table, 17)) == regs.QT_RESET_VALUE
        await self.clean_frame("clean frame after reset", banks)


@pyuvm.test()
class ResetMidTraffic(ResetTest):
    """Resets with records flowing and the output stalled, during a record error and during a build."""

    watchdog_cycles = 900_000

    async def body(self):
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [scaled_table(ANNEX_K_LUMA, 30), scaled_table(ANNEX_K_CHROMA, 30)]]

        # records flowing, output stalled
        for stall, delay in (("stop", 900), ("random", 2500), ("stop", 150)):
            await self.program_qt([self.qt[0], banks[1]])
            spec = FrameSpec(64, 48, 1, rows_per_slice=2, qbank=1, content="random", rng=self.np_rng,
                             qtables=banks[1])
            self.bs.set_backpressure(stall)
            self.rec.set_gaps("random")
            await self.run_frame(spec, wait=False)
            await ClockCycles(self.dut.clk, delay)
            assert self.rec.source.count() or not self.rec.source.idle(), "records had stopped before the reset"
            await self.reset_and_probe(f"reset with the output {stall}")
            for bank in range(2):
                assert await self.read_reg(regs.qt_addr(bank, 1, 40)) == regs.QT_RESET_VALUE, \
                    "QT not back at 1 after reset"
            await self.clean_frame(f"clean frame after a reset with the output {stall}", banks)

        # right after a short record
        spec = FrameSpec(64, 32, 2, rows_per_slice=1, qbank=1, content="random", rng=self.np_rng,
                         qtables=banks[1])
        spec.records[3] = short(spec.records[3], 5)
        self.bs.set_backpressure("random")
        before = len(self.rec.accepted_last)
        await self.run_frame(spec, wait=False)
        while len(self.rec.accepted_last) < before + 4:
            await ClockCycles(self.dut.clk, 1)
        await ClockCycles(self.dut.clk, 3)
        await self.reset_and_probe("reset after a short record")
        await self.clean_frame("clean frame after a reset during an error", banks)

        # during a table build
        spec = FrameSpec(32, 32, 1, rows_per_slice=1, adapt=1, qbank=1, content="random", rng=self.np_rng,
                         qtables=banks[1])
        result, first = await self.run_frame(spec, wait=False)
        await self.bs.wait_packets(first + len(result.packets))
        busy = False
        for _ in range(200):
            if (await self.status()) & regs.STATUS_BUILD_BUSY:
                busy = True
                break
        assert busy, "no table build seen after an adaptive frame"
        await self.reset_and_probe("reset during a table build")
        await self.clean_frame("clean frame after a reset during a build", banks, adapt=1)
        assert regs.status_fields(await self.status())["cur_set"] == 0
