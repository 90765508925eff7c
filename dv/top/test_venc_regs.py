"""Register access, loss reports and the reference write port of jv_venc."""

import pyuvm
from cocotb.triggers import ClockCycles

from venc_agents import LossReport, cycles_now
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, EVENT_BIT, FrameSpec, VencTest, regs

RO_REGISTERS = [regs.ID, regs.STATUS, regs.FRAME_NUM, regs.SLICE_BITS, regs.SLICE_BYTES,
                regs.BUILD_CYCLES, regs.FB_BOUND, regs.REFRESH_POS]
UNMAPPED = [0x078, 0x07C, 0x098, 0x100, 0x200, 0x3FC]
MISALIGNED = [0x001, 0x006, 0x007, 0x025, 0x082, 0x401, 0x7FF]


@pyuvm.test()
class RegisterAccess(VencTest):
    """Reset values, RW/RO/RW1C behaviour, PSLVERR cases, counters and the interrupt."""

    watchdog_cycles = 150_000

    async def body(self):
        # reset values
        for addr, value in sorted(regs.RESET_VALUE.items()):
            seen = await self.read_reg(addr)
            assert seen == value, f"reset value of 0x{addr:03x}: 0x{seen:08x}, expected 0x{value:08x}"
        for bank in range(2):
            for table in range(2):
                for k in range(64):
                    seen = await self.read_reg(regs.qt_addr(bank, table, k))
                    assert seen == regs.QT_RESET_VALUE, f"QT {bank}/{table}/{k} resets to {seen}"

        # read-write registers keep their writable bits
        for addr, mask in regs.WRITE_MASK.items():
            for value in (0xFFFFFFFF, 0, self.rng.getrandbits(32), self.rng.getrandbits(32)):
                await self.write_reg(addr, value)
                seen = await self.read_reg(addr)
                assert seen == value & mask, f"0x{addr:03x} wrote 0x{value:08x} read 0x{seen:08x}"
            await self.write_reg(addr, regs.RESET_VALUE[addr])
        for k in (0, 1, 37, 63):
            value = self.rng.randint(1, 255)
            await self.write_reg(regs.qt_addr(1, 1, k), value)
            assert await self.read_reg(regs.qt_addr(1, 1, k)) == value
            await self.write_reg(regs.qt_addr(1, 1, k), 1)

        # read-only registers ignore writes
        for addr in RO_REGISTERS:
            before = await self.read_reg(addr)
            transfer = await self.write_reg(addr, ~before & 0xFFFFFFFF, error=None)
            seen = await self.read_reg(addr)
            assert seen == before, f"RO 0x{addr:03x} changed from 0x{before:08x} to 0x{seen:08x}"
            self.logger.info(f"write to RO 0x{addr:03x} completed with PSLVERR={int(transfer.slverr)}")

        # error responses
        for addr in UNMAPPED + MISALIGNED:
            value = await self.read_reg(addr, error=True)
            assert value == 0, f"read of 0x{addr:03x} returned 0x{value:08x} with PSLVERR"
            await self.write_reg(addr, 0xFFFFFFFF, error=True)
        await self.write_reg(regs.CTRL, 0x0A)
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            await self.write_reg(regs.CTRL, 0x15, strb=strobe, error=True)
            await self.write_reg(regs.BUDGET, 0x1234, strb=strobe, error=True)
            await self.write_reg(regs.qt_addr(0, 0, 5), 9, strb=strobe, error=True)
        assert await self.read_reg(regs.CTRL) == 0x0A, "a partial-strobe write changed CTRL"
        assert await self.read_reg(regs.BUDGET) == 0xFFFFFFFF, "a partial-strobe write changed BUDGET"
        assert await self.read_reg(regs.qt_addr(0, 0, 5)) == 1, "a partial-strobe write changed QT"
        await self.write_reg(regs.qt_addr(0, 1, 9), 0, error=True)
        assert await self.read_reg(regs.qt_addr(0, 1, 9)) == 1, "a QT write of 0 changed the entry"
        await self.write_reg(regs.CTRL, 0)
        misaligned_write = await self.read_reg(regs.SIZE)
        await self.write_reg(regs.SIZE + 2, 0x00400040, error=True)
        assert await self.read_reg(regs.SIZE) == misaligned_write, "a misaligned write changed SIZE"

        # events, counters and the interrupt
        self.loss.send([LossReport(self.rng.getrandbits(16), self.rng.getrandbits(9), self.rng.getrandbits(1))
                        for _ in range(3)])
        await self.loss.idle()
        self.axi.inject(bresp=0)
        self.axi.inject(bresp=2, bid=5)
        self.axi.inject(bresp=3, bid=1)
        await ClockCycles(self.dut.clk, 20)
        assert len(self.axi.responses_accepted) == 3, f"B responses accepted: {self.axi.responses_accepted}"
        loss_bit = 1 << EVENT_BIT["LOSS"]
        axi_bit = 1 << EVENT_BIT["AXI_ERR"]
        assert await self.read_reg(regs.EVENT) == loss_bit | axi_bit
        assert await self.read_reg(regs.cnt_addr("LOSS")) == 3
        assert await self.read_reg(regs.cnt_addr("AXI_ERR")) == 2
        assert int(self.dut.irq.value) == 0, "irq_o high with IRQ_EN clear"
        await self.write_reg(regs.IRQ_EN, axi_bit)
        await ClockCycles(self.dut.clk, 3)
        assert int(self.dut.irq.value) == 1, "irq_o low with an enabled event pending"
        await self.write_reg(regs.EVENT, 0)
        assert await self.read_reg(regs.EVENT) == loss_bit | axi_bit, "writing zeros cleared EVENT bits"
        await self.write_reg(regs.EVENT, loss_bit)
        assert await self.read_reg(regs.EVENT) == axi_bit, "RW1C cleared the wrong bits"
        assert int(self.dut.irq.value) == 1
        await self.write_reg(regs.IRQ_EN, loss_bit)
        await ClockCycles(self.dut.clk, 3)
        assert int(self.dut.irq.value) == 0, "irq_o high with the pending event masked"
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await ClockCycles(self.dut.clk, 3)
        assert int(self.dut.irq.value) == 1
        await self.write_reg(regs.EVENT, regs.EVENT_MASK)
        await ClockCycles(self.dut.clk, 3)
        assert int(self.dut.irq.value) == 0, "irq_o high after EVENT was cleared"
        assert await self.read_reg(regs.EVENT) == 0
        await self.write_reg(regs.cnt_addr("LOSS"), 0x55)
        assert await self.read_reg(regs.cnt_addr("LOSS")) == 0, "a write did not clear CNT_LOSS"
        assert await self.read_reg(regs.cnt_addr("AXI_ERR")) == 2, "clearing CNT_LOSS touched CNT_AXI_ERR"
        await self.write_reg(regs.cnt_addr("AXI_ERR"), 0xFFFFFFFF)
        assert await self.read_reg(regs.cnt_addr("AXI_ERR")) == 0

        # quantization bank locked by an open frame
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [list(reversed(ANNEX_K_LUMA)), ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        spec = FrameSpec(48, 32, 1, rows_per_slice=1, qbank=1, rng=self.np_rng, qtables=banks[1])
        self.bs.set_backpressure("stop")
        result, first = await self.run_frame(spec, wait=False)
        while not (await self.status()) & regs.STATUS_FRAME_OPEN:
            await ClockCycles(self.dut.clk, 10)
        await self.write_reg(regs.qt_addr(1, 0, 0), 77, error=True)
        await self.write_reg(regs.qt_addr(1, 1, 63), 77, error=True)
        assert await self.read_reg(regs.qt_addr(1, 0, 0)) == banks[1][0][0], "locked QT bank changed"
        start = cycles_now()
        await self.write_reg(regs.qt_addr(0, 0, 0), 3)
        self.metric("qt_write_cycles", cycles_now() - start, "cycles")
        self.qt[0][0][0] = 3
        self.bs.set_backpressure("random")
        await self.finish_frame(result, first)
        frame_num = await self.read_reg(regs.FRAME_NUM)
        assert frame_num == (result.packets[0][0] >> 4) & 0xFFFF, f"FRAME_NUM {frame_num}"
        await self.write_reg(regs.qt_addr(1, 0, 0), 77)
        self.qt[1][0][0] = 77
        await self.check_events()

        # slice statistics
        bytes_max = await self.read_reg(regs.SLICE_BYTES_MAX)
        assert bytes_max == max(len(data) for _, data in result.packets[1:]), f"SLICE_BYTES_MAX {bytes_max}"
        assert await self.read_reg(regs.SLICE_BYTES) == len(result.packets[-1][1])
        assert await self.read_reg(regs.SLICE_BITS) == result.slice_bits[-1]
        assert await self.read_reg(regs.FB_BOUND) == result.fb_bound
        await self.write_reg(regs.SLICE_BYTES_MAX, 0x1234)
        assert await self.read_reg(regs.SLICE_BYTES_MAX) == 0, "a write did not clear SLICE_BYTES_MAX"


@pyuvm.test()
class LossReports(VencTest):
    """Loss reports are accepted, counted and flagged, show in STATUS.LOSS_BUSY, and a burst meets a frame start.

    Only JPEG frames run, so the history is empty and a report has no outcome but EVENT.LOSS.
    """

    watchdog_cycles = 120_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)

        # scattered reports while a frame runs
        spec = FrameSpec(64, 32, 2, rows_per_slice=2, rng=self.np_rng, qtables=banks[0])
        self.bs.set_backpressure("random")
        result, first = await self.run_frame(spec, wait=False)
        for _ in range(6):
            await ClockCycles(self.dut.clk, self.rng.randint(1, 300))
            self.loss.send([LossReport(self.rng.getrandbits(16), self.rng.getrandbits(9), self.rng.getrandbits(1))])
        await self.finish_frame(result, first)
        await self.loss.idle()
        await self.check_events(extra={"LOSS": 6})

        # a continuous burst that spans the next frame's start
        self.bs.set_backpressure("none")
        burst = [LossReport(index, index % 512, index & 1) for index in range(400)]
        before = len(self.loss.accepted)
        self.loss.send(burst)
        await ClockCycles(self.dut.clk, 20)
        status = await self.status()
        assert status & regs.STATUS_LOSS_BUSY, f"STATUS.LOSS_BUSY clear during a burst of reports: 0x{status:08x}"
        spec = FrameSpec(32, 16, 1, rows_per_slice=1, rng=self.np_rng, qtables=banks[0])
        result, first = await self.run_frame(spec, wait=False)
        await self.bs.wait_packets(first + 1)
        header_cycle = self.bs.packets[first].first_cycle
        await self.loss.idle()
        cycles = [cycle for cycle, _ in self.loss.accepted[before:]]
        assert len(cycles) == len(burst), f"{len(cycles)} of {len(burst)} reports accepted"
        assert cycles[0] < header_cycle - 2 and cycles[-1] > header_cycle, \
            f"burst {cycles[0]}..{cycles[-1]} does not span the frame start before cycle {header_cycle}"
        # at most four reports are ahead of the last one, and each is applied within 16 cycles
        await ClockCycles(self.dut.clk, 100)
        status = await self.status()
        assert not status & (regs.STATUS_LOSS_BUSY | regs.STATUS_LOST_HDR), \
            f"STATUS 0x{status:08x} after the reports were applied, with no link frame in the history"
        await self.finish_frame(result, first)
        await self.check_events(extra={"LOSS": len(burst)})


@pyuvm.test()
class ReferencePortIdle(VencTest):
    """In JPEG mode the write master stays idle, B is always ready, and error responses are flagged."""

    watchdog_cycles = 60_000

    async def body(self):
        assert int(self.dut.axi_bready.value) == 1, "axi_bready_o low after reset"
        for index in range(8):
            self.axi.inject(bresp=index % 4, bid=index)
            await ClockCycles(self.dut.clk, self.rng.randint(0, 3))
        await ClockCycles(self.dut.clk, 10)
        assert len(self.axi.responses_accepted) == 8
        await self.check_events(extra={"AXI_ERR": 6})
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        spec = FrameSpec(40, 24, 3, rows_per_slice=2, rng=self.np_rng, qtables=banks[0])
        await self.run_frame(spec)
        await self.check_events()
