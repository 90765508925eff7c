"""Register map, access types, every EVENT source with its counter and interrupt, and the first cycle after reset."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from venc_agents import LossReport, cycles_now
from venc_env import FrameSpec, regs
from venc_link import LinkScene, LinkSpec, LinkTest, layout_for, link_banks
from test_venc_budget import admission_limit
from test_venc_corner import CornerTest, apb_transfer, at_edge, offer_loss, offer_record_beat, offer_response
from test_venc_errors import find_code_table
from test_venc_link_err import SlaveResetEnv
from jv_model.records import Record, beat_stream, header_beat, overlong, record_at, short

# register map of the interface manual, section "Registers": address, name, access, reset value, writable bits
RO, RW, RW1C, WC = "RO", "RW", "RW1C", "WC"
EVENTS = ("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC", "PARITY", "REJECT", "FALLBACK", "LOSS",
          "FRAME_DONE", "BUILD_DONE", "AXI_ERR", "LOSS_ERR", "LOSS_INTRA")
BIT = {name: bit for bit, name in enumerate(EVENTS)}
ALL_EVENTS = (1 << len(EVENTS)) - 1
REGISTERS = [
    (0x000, "ID", RO, 0x4A560100, 0),
    (0x004, "CTRL", RW, 0, 0x0000001F),
    (0x008, "SIZE", RW, 0, 0x1FFF1FFF),
    (0x00C, "SLICE", RW, 0, 0x000003FF),
    (0x010, "BUDGET", RW, 0xFFFFFFFF, 0xFFFFFFFF),
    (0x014, "LAMBDA", RW, 0, 0x0000FFFF),
    (0x018, "REFRESH", RW, 0, 0x000000FF),
    (0x01C, "VRANGE", RW, 0, 0x00FF00FF),
    (0x020, "STATUS", RO, 0x00000081, 0),
    (0x024, "EVENT", RW1C, 0, ALL_EVENTS),
    (0x028, "IRQ_EN", RW, 0, ALL_EVENTS),
    (0x02C, "FRAME_NUM", RO, 0, 0),
    (0x030, "REF_BASE0", RW, 0, 0xFFFFFFFF),
    (0x034, "REF_BASE1", RW, 0, 0xFFFFFFFF),
    (0x038, "REF_STRIDE", RW, 0, 0xFFFFFF00),
    (0x03C, "REF_CHROMA", RW, 0, 0xFFFFFF80),
] + [(0x040 + 4 * bit, f"CNT_{name}", WC, 0, 0) for bit, name in enumerate(EVENTS)] + [
    (0x080, "SLICE_BITS", RO, 0, 0),
    (0x084, "SLICE_BYTES", RO, 0, 0),
    (0x088, "SLICE_BYTES_MAX", WC, 0, 0),
    (0x08C, "BUILD_CYCLES", RO, 0, 0),
    (0x090, "FB_BOUND", RO, 0, 0),
    (0x094, "REFRESH_POS", RO, 0, 0),
]
LISTED = {address: (name, access, reset, mask) for address, name, access, reset, mask in REGISTERS}
QT_FIRST, QT_LAST = 0x400, 0x7FC
# fields that RO registers can hold; every other bit is reserved
RO_FIELDS = {0x020: 0x3FF, 0x02C: 0xFFFF, 0x094: 0x1FF}
STATUS_LOST_HDR = 1 << 8
STATUS_LOSS_BUSY = 1 << 9
SLVERR = 2
FIRST_EDGE = regs.FIRST_TRANSFER_EDGE


def cnt(name):
    return 0x040 + 4 * BIT[name]


def mask_of(*names):
    value = 0
    for name in names:
        value |= 1 << BIT[name]
    return value


def names_of(value):
    return " ".join(name for name in EVENTS if value >> BIT[name] & 1) or "none"


class EventChecks:
    """Checks of one EVENT bit against its counter, IRQ_EN and irq_o, shared by the JPEG and link tests."""

    def soft_check(self, condition, text):
        if not condition:
            self.logger.error(text)
            self.failures.append(text)

    def final_check(self):
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    async def rd(self, addr, label="after reset"):
        """Read with the PSLVERR that the manual gives: 0 for a listed word, 1 for any other address."""
        value = await self.read_reg(addr, error=None)
        error = self.apb.transfers[-1].slverr
        wanted = not (addr % 4 == 0 and (addr in LISTED or QT_FIRST <= addr <= QT_LAST))
        self.soft_check(error == wanted, f"{label}: read of 0x{addr:03x} completed with PSLVERR {int(error)}")
        return value

    async def wr(self, addr, value, label="write"):
        """Write to a listed word, which must complete without PSLVERR."""
        transfer = await self.write_reg(addr, value, error=None)
        self.soft_check(not transfer.slverr, f"{label}: write of 0x{value:08x} to 0x{addr:03x} completed with PSLVERR "
                        f"({transfer})")
        return transfer

    async def irq_after_write(self, addr, value, expected, label):
        """An APB write whose effect on irq_o must show exactly one edge after the completing edge."""
        dut = self.dut
        before = int(dut.irq.value)
        completed, _, error = await apb_transfer(dut, cycles_now() + 3, addr, True, value)
        self.soft_check(not error, f"{label}: write of 0x{value:08x} to 0x{addr:03x} completed with PSLVERR")
        await RisingEdge(dut.clk)
        at_next = int(dut.irq.value)
        await RisingEdge(dut.clk)
        after = int(dut.irq.value)
        self.soft_check(at_next == before and after == expected,
                        f"{label}: irq_o {before} -> {at_next} -> {after} over the two edges after the write of "
                        f"0x{value:05x} to 0x{addr:03x} at edge {completed}, expected {before} -> {before} -> "
                        f"{expected}")

    async def check_bit(self, name, count, label):
        """EVENT.name set with CNT_name at count; IRQ_EN gates it onto irq_o; RW1C clears it alone."""
        bit = 1 << BIT[name]
        event = await self.read_reg(regs.EVENT)
        self.soft_check(event & bit, f"{label}: EVENT.{name} clear, EVENT holds {names_of(event)}")
        self.soft_check(not event & ~ALL_EVENTS, f"{label}: EVENT reserved bits set, 0x{event:08x}")
        seen = await self.read_reg(cnt(name))
        self.soft_check(seen == count, f"{label}: CNT_{name} reads {seen}, expected {count}")
        await self.irq_after_write(regs.IRQ_EN, 0, 0, f"{label}, IRQ_EN clear")
        await self.irq_after_write(regs.IRQ_EN, bit, 1, f"{label}, only {name} enabled")
        others = event & ~bit
        await self.irq_after_write(regs.IRQ_EN, ALL_EVENTS & ~bit, int(bool(others)),
                                   f"{label}, every bit but {name} enabled with {names_of(others)} pending")
        await self.irq_after_write(regs.IRQ_EN, bit, 1, f"{label}, only {name} enabled again")
        await self.irq_after_write(regs.EVENT, bit, 0, f"{label}, EVENT.{name} cleared")
        remaining = await self.read_reg(regs.EVENT)
        self.soft_check(remaining == others, f"{label}: clearing EVENT.{name} leaves {names_of(remaining)}, "
                        f"expected {names_of(others)}")
        await self.write_reg(regs.IRQ_EN, 0)
        return event

    async def clear_events(self):
        await self.write_reg(regs.EVENT, ALL_EVENTS)
        for name in EVENTS:
            await self.write_reg(cnt(name), 0)
        self.counts = {name: [0, 0] for name in regs.EVENT_NAMES}


@pyuvm.test()
class RegisterMap(EventChecks, CornerTest):
    """Every word address of the map after reset, walking ones and zeros, and each access type."""

    watchdog_cycles = 400_000

    def finish_probe_record(self):
        """The record of CornerTest.probe_model: a grayscale MCU at (0, 0) with sof."""
        samples = [0x40 * 0x01010101010101010101010101010101] * 4
        self.rec.send_beats([(header_beat(0, 0, True), False)] +
                            [(beat, index == len(samples) - 1) for index, beat in enumerate(samples)])

    async def body(self):
        dut = self.dut

        # every word from 0x000 to 0x3FC, and a sample of the QT words, after reset
        for addr in range(0, QT_FIRST, 4):
            value = await self.rd(addr)
            if addr in LISTED:
                name, _, reset, _ = LISTED[addr]
                self.soft_check(value == reset, f"{name} at 0x{addr:03x} resets to 0x{value:08x}, the manual "
                                f"gives 0x{reset:08x}")
            else:
                self.soft_check(value == 0, f"unlisted 0x{addr:03x} reads 0x{value:08x} with PSLVERR")
        for addr in range(QT_FIRST, QT_LAST + 4, 4 * 17):
            value = await self.rd(addr)
            self.soft_check(value == 1, f"QT word 0x{addr:03x} resets to {value}")

        # misaligned and unlisted addresses: PSLVERR, read 0, write changes nothing
        for addr in sorted(LISTED):
            for offset in (1, 2, 3):
                value = await self.read_reg(addr + offset, error=True)
                self.soft_check(value == 0, f"misaligned read of 0x{addr + offset:03x} returns 0x{value:08x}")
                await self.write_reg(addr + offset, 0xFFFFFFFF, error=True)
        for addr in (0x078, 0x07C, 0x098, 0x09C, 0x0FC, 0x200, 0x3FC):
            await self.write_reg(addr, 0xFFFFFFFF, error=True)
        await self.write_reg(QT_FIRST + 2, 0x55, error=True)
        for addr, (name, _, reset, _) in sorted(LISTED.items()):
            value = await self.rd(addr)
            self.soft_check(value == reset, f"{name} reads 0x{value:08x} after misaligned and unlisted writes")
        self.soft_check(await self.rd(QT_FIRST) == 1, "a misaligned write changed QT entry 0")

        # RW: walking ones and walking zeros over all 32 bits
        rw = [(addr, name, mask) for addr, (name, access, _, mask) in sorted(LISTED.items()) if access == RW]
        for addr, name, mask in rw:
            for bit in range(32):
                for value in (1 << bit, ~(1 << bit) & 0xFFFFFFFF):
                    await self.wr(addr, value)
                    seen = await self.rd(addr)
                    self.soft_check(seen == value & mask, f"{name}: wrote 0x{value:08x}, read 0x{seen:08x}, "
                                    f"writable bits 0x{mask:08x}")
        # no register aliases another
        written = {addr: self.rng.getrandbits(32) for addr, _, _ in rw}
        for addr, value in written.items():
            await self.wr(addr, value)
        for addr, name, mask in rw:
            seen = await self.rd(addr)
            self.soft_check(seen == written[addr] & mask, f"{name} reads 0x{seen:08x} after writes to every RW "
                            f"register, expected 0x{written[addr] & mask:08x}")
        await self.wr(regs.IRQ_EN, 0)
        for addr, name, _ in rw:
            await self.wr(addr, LISTED[addr][2])

        # RO: a write completes without error and changes nothing
        for addr, (name, access, reset, _) in sorted(LISTED.items()):
            if access != RO:
                continue
            for value in [0xFFFFFFFF, 0] + [1 << bit for bit in range(0, 32, 3)]:
                transfer = await self.write_reg(addr, value, error=None)
                self.soft_check(not transfer.slverr, f"write of 0x{value:08x} to RO {name} completed with PSLVERR")
            seen = await self.rd(addr)
            self.soft_check(seen == reset, f"RO {name} reads 0x{seen:08x} after writes")

        # events to clear: three loss reports, two error responses, a record before any frame, then a frame of size 0,
        # whose own record and the record after it are discarded
        self.loss.send([LossReport(0x100 + index, index, index & 1) for index in range(3)])
        self.axi.inject(bresp=SLVERR)
        self.axi.inject(bresp=3)
        stray = Record(0, 0, False, [header_beat(1, 0, False)] + [0] * 4, 4)
        self.rec.send_beats(beat_stream([stray]))
        await self.rec.idle()
        self.finish_probe_record()
        self.rec.send_beats(beat_stream([stray]))
        await self.loss.idle()
        await self.rec.idle()
        await ClockCycles(dut.clk, 60)
        self.probe_model(chroma=0)
        raised = mask_of("LOSS", "AXI_ERR", "EXTRA_REC", "REJECT")
        expected_counts = {"LOSS": 3, "AXI_ERR": 2, "EXTRA_REC": 3, "REJECT": 1}
        event = await self.rd(regs.EVENT)
        self.soft_check(event == raised, f"EVENT {names_of(event)} after the reports, responses and the record, "
                        f"expected {names_of(raised)}")
        for name, count in expected_counts.items():
            seen = await self.rd(cnt(name))
            self.soft_check(seen == count, f"CNT_{name} reads {seen}, expected {count}")

        # RW1C: zeros and reserved bits clear nothing, each one clears its own bit only
        for value in (0, ~ALL_EVENTS & 0xFFFFFFFF):
            await self.wr(regs.EVENT, value)
            seen = await self.rd(regs.EVENT)
            self.soft_check(seen == raised, f"EVENT write of 0x{value:08x} leaves {names_of(seen)}")
        pending = raised
        for bit in range(32):
            await self.wr(regs.EVENT, 1 << bit)
            pending &= ~(1 << bit)
            seen = await self.rd(regs.EVENT)
            self.soft_check(seen == pending, f"EVENT write of bit {bit} leaves {names_of(seen)}, expected "
                            f"{names_of(pending)}")

        # WC: any data clears, and no data sets a clear counter
        for name, data in (("LOSS", 0), ("AXI_ERR", 0xFFFFFFFF), ("EXTRA_REC", 0x5A5A5A5A), ("REJECT", 1)):
            await self.wr(cnt(name), data)
            seen = await self.rd(cnt(name))
            self.soft_check(seen == 0, f"CNT_{name} reads {seen} after a write of 0x{data:08x}")
        for addr, (name, access, _, _) in sorted(LISTED.items()):
            if access != WC:
                continue
            for bit in range(32):
                await self.wr(addr, 1 << bit)
                seen = await self.rd(addr)
                self.soft_check(seen == 0, f"{name} reads 0x{seen:08x} after a write of bit {bit}")

        # the walking pattern again with every EVENT bit that software can reach through the ports pending
        self.loss.send([LossReport(0x200, 0, 0)])
        self.axi.inject(bresp=SLVERR)
        await self.loss.idle()
        await ClockCycles(dut.clk, 20)
        await self.wr(regs.EVENT, ~mask_of("LOSS") & 0xFFFFFFFF)
        seen = await self.rd(regs.EVENT)
        self.soft_check(seen == mask_of("LOSS"), f"writing every bit but LOSS leaves {names_of(seen)}")
        await self.clear_events()

        # QT: every entry takes bits 7:0 of a write, and the other bits are dropped
        entries = {}
        for addr in range(QT_FIRST, QT_LAST + 4, 4):
            value = self.rng.randint(1, 255)
            entries[addr] = value
            await self.wr(addr, value | self.rng.getrandbits(24) << 8)
        for addr, value in entries.items():
            seen = await self.rd(addr)
            self.soft_check(seen == value, f"QT word 0x{addr:03x} reads 0x{seen:08x}, written 0x{value:02x} with "
                            "other bits above 7")
        for bank, table, k in ((0, 0, 0), (0, 1, 63), (1, 0, 1), (1, 1, 62)):
            addr = regs.qt_addr(bank, table, k)
            for bit in range(8):
                for value in (1 << bit, ~(1 << bit) & 0xFF):
                    await self.wr(addr, value | 0xFFFFFF00)
                    seen = await self.rd(addr)
                    self.soft_check(seen == value, f"QT {bank}/{table}/{k}: wrote 0x{value:02x}, read 0x{seen:08x}")
            for bit in range(8, 32):
                await self.write_reg(addr, 1 << bit, error=True)
            seen = await self.rd(addr)
            self.soft_check(seen == value, f"QT {bank}/{table}/{k} reads 0x{seen:02x} after writes with bits 7:0 "
                            "zero, which must fail")
            entries[addr] = value
        for bank in range(2):
            for table in range(2):
                for k in range(64):
                    self.qt[bank][table][k] = entries[regs.qt_addr(bank, table, k)]

        # PREADY in access-phase cycle 2, or 23 for a QT write that is not refused at once
        qt = regs.qt_addr(1, 0, 7)
        cases = [(addr, False, 0, 0xF, 2, False) for addr in sorted(LISTED)]
        cases += [(regs.CTRL, True, 0x15, 0xF, 2, False), (regs.IRQ_EN, True, 0, 0xF, 2, False),
                  (cnt("LOSS"), True, 0, 0xF, 2, False), (regs.ID, True, 0, 0xF, 2, False),
                  (regs.CTRL, True, 0x15, 0x7, 2, True), (0x07C, False, 0, 0xF, 2, True), (0x07C, True, 0, 0xF, 2, True),
                  (regs.SIZE + 1, False, 0, 0xF, 2, True), (qt, False, 0, 0xF, 2, False), (qt, True, 0x100, 0xF, 2, True),
                  (qt, True, 0x12, 0xE, 2, True), (qt, True, 0x12, 0xF, 23, False), (qt + 3, True, 0x12, 0xF, 2, True)]
        for addr, write, data, strobe, cycles, error in cases:
            setup = cycles_now() + 3
            completed, _, seen_error = await apb_transfer(dut, setup, addr, write, data, strobe)
            kind = "write" if write else "read"
            self.soft_check(completed - setup == cycles and seen_error == error,
                            f"{kind} of 0x{addr:03x} with data 0x{data:x} and strobes 0x{strobe:x} completes in access "
                            f"cycle {completed - setup} with PSLVERR {seen_error}, expected cycle {cycles} with "
                            f"PSLVERR {int(error)}")
        # let the agent's monitor log the last hand-driven transfer before the agent runs its own
        await ClockCycles(dut.clk, 2)
        await self.wr(regs.CTRL, 0)
        self.soft_check(await self.rd(qt) == 0x12, "the QT write of 0x12 did not take")
        self.qt[1][0][7] = 0x12

        # a frame on these entries still matches the model, and its RO registers keep their reserved bits clear
        spec = FrameSpec(32, 16, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=self.qt[0])
        self.bs.set_backpressure("random")
        result, first = await self.coded_frame(spec, "frame on the walked QT entries")
        for addr, fields in RO_FIELDS.items():
            value = await self.rd(addr)
            self.soft_check(not value & ~fields, f"{LISTED[addr][0]} reads 0x{value:08x}, reserved bits set")
        bytes_max = await self.rd(regs.SLICE_BYTES_MAX)
        self.soft_check(bytes_max and bytes_max == max(len(data) for _, data in result.packets[1:]),
                        f"SLICE_BYTES_MAX reads {bytes_max}")
        await self.wr(regs.SLICE_BYTES_MAX, 0)
        self.soft_check(await self.rd(regs.SLICE_BYTES_MAX) == 0, "SLICE_BYTES_MAX not cleared by a write of 0")
        await self.check_events()
        self.final_check()


class BeatLog:
    """Acceptance edge and TLAST of every record beat."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.rec_tvalid.value == 1 and dut.rec_tready.value == 1 and dut.rst_n.value == 1:
                self.beats.append((cycles_now(), int(dut.rec_tlast.value)))


@pyuvm.test()
class EventSources(EventChecks, CornerTest):
    """Each EVENT bit of the JPEG mode from a directed case, with its counter, IRQ_EN and irq_o."""

    watchdog_cycles = 900_000

    async def frame_case(self, name, spec, label, count=None, **model_kwargs):
        """One frame whose model result raises name; the other bits against the model, then name's own checks."""
        await self.clear_events()
        result, first = await self.run_frame(spec, label=label, **model_kwargs)
        self.soft_check(result.events[name], f"{label}: the model does not raise {name}, the stimulus is wrong")
        wanted = result.events[name] if count is None else count
        event = await self.check_events(clear=False)
        await self.check_bit(name, wanted, label)
        await self.clear_events()
        return result, first, event

    async def status_edges(self, field, limit=20_000):
        """Back-to-back STATUS reads until field has been seen high and then low; (completion edge, bit) pairs."""
        samples = []
        seen_high = False
        for _ in range(limit):
            value = await self.read_reg(regs.STATUS)
            high = bool(value & field)
            samples.append((self.apb.transfers[-1].cycle, high))
            seen_high |= high
            if seen_high and not high:
                break
        return samples

    async def timed_case(self, name, spec, field, field_name):
        """A frame that raises name at the edge at which a STATUS field falls; the edge is bounded by STATUS reads.

        A read that completes at edge c returns the value held after edge c - 2, so a field read high at c1 and
        low at the next read c2 fell at an edge in [c1 - 1, c2 - 2]. The event, set at that edge, shows on irq_o
        two edges later.
        """
        label = f"{name} case"
        await self.clear_events()
        await self.program_frame(spec)
        await self.write_reg(regs.IRQ_EN, mask_of(name))
        result = self.predict(spec)
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, label)
        watch = cocotb.start_soon(self.watch_irq(name))
        poller = None
        if field == regs.STATUS_FRAME_OPEN:
            poller = cocotb.start_soon(self.status_edges(field))
            await ClockCycles(self.dut.clk, 4)
        self.rec.send_beats(beat_stream(spec.records))
        if poller is None:
            await self.rec.idle()
            await self.bs.wait_packets(first + len(result.packets))
            poller = cocotb.start_soon(self.status_edges(field))
        samples = await poller
        await self.rec.idle()
        await self.bs.wait_packets(first + len(result.packets))
        await ClockCycles(self.dut.clk, 20)
        watch.cancel()
        rise = self.irq_rises.pop(name, None)
        highs = [index for index, (_, high) in enumerate(samples) if high]
        if not highs or highs[-1] + 1 >= len(samples):
            self.soft_check(False, f"{label}: STATUS.{field_name} not seen to rise and fall in {len(samples)} reads")
        else:
            low_edge, high_edge = samples[highs[-1]][0] - 1, samples[highs[-1] + 1][0] - 2
            self.logger.info(f"{label}: {field_name} falls at an edge in [{low_edge}, {high_edge}], irq_o first "
                             f"sampled high at {rise}")
            self.soft_check(rise is not None and low_edge <= rise - 2 <= high_edge,
                            f"{label}: {field_name} falls at an edge in [{low_edge}, {high_edge}], but irq_o was first "
                            f"sampled high at {rise}, so EVENT.{name} was set at {None if rise is None else rise - 2}")
        await self.write_reg(regs.IRQ_EN, 0)
        self.soft_check(result.events[name] == 1, f"{label}: the model counts {result.events[name]} {name}")
        await self.check_events(clear=False)
        await self.check_bit(name, 1, label)
        await self.clear_events()
        return result

    async def watch_irq(self, name):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.irq.value == 1:
                self.irq_rises.setdefault(name, cycles_now())
                return

    async def body(self):
        dut = self.dut
        self.log_beats = BeatLog(dut)
        self.irq_rises = {}
        banks = self.banks(80)
        await self.program_qt(banks)
        self.bs.set_backpressure("random")

        def frame(width=32, height=16, chroma=1, **kwargs):
            return FrameSpec(width, height, chroma, rows_per_slice=1, content="random", rng=self.np_rng,
                             qtables=banks[kwargs.get("qbank", 0)], **kwargs)

        # SHORT_REC and LONG_REC, each set one edge after the sample beat at which it is found
        # the short record shows itself at its TLAST beat, the overlong one at its 25th beat, three before TLAST
        for name, damage, found in (("SHORT_REC", lambda record: short(record, 6), 0),
                                    ("LONG_REC", lambda record: overlong(record, 3), -3)):
            spec = frame()
            spec.records[1] = damage(spec.records[1])
            await self.clear_events()
            await self.write_reg(regs.IRQ_EN, mask_of(name))
            before = len(self.log_beats.beats)
            watch = cocotb.start_soon(self.watch_irq(name))
            result, first = await self.run_frame(spec, label=f"{name} case")
            watch.cancel()
            accepted = self.log_beats.beats[before:]
            ends = [index for index, (_, last) in enumerate(accepted) if last]
            self.soft_check(len(ends) >= 2, f"{name} case: {len(ends)} TLAST beats taken")
            if len(ends) >= 2:
                found_edge = accepted[ends[1] + found][0]
                rise = self.irq_rises.get(name)
                self.logger.info(f"{name}: beat taken at edge {found_edge}, irq_o first sampled high at {rise}")
                self.soft_check(rise == found_edge + 3,
                                f"{name}: the beat that shows it is taken at edge {found_edge}, so EVENT.{name} is "
                                f"set at {found_edge + 1} and irq_o at {found_edge + 2}; irq_o was first sampled "
                                f"high at {rise}, expected {found_edge + 3}")
            self.irq_rises.pop(name, None)
            await self.write_reg(regs.IRQ_EN, 0)
            self.soft_check(result.events[name] == 1, f"the model counts {result.events[name]} {name}")
            await self.check_events(clear=False)
            await self.check_bit(name, 1, f"{name} case")
            await self.clear_events()

        # ORDER: a record two positions ahead, then the rest of the frame
        spec = frame(48, 16)
        spec.records = [spec.records[0], spec.records[2]]
        await self.frame_case("ORDER", spec, "ORDER case")

        # EXTRA_REC: a record after the last MCU of the frame
        spec = frame()
        spec.records = spec.records + [record_at(spec.records[1], 0, 0)]
        await self.frame_case("EXTRA_REC", spec, "EXTRA_REC case")

        # REJECT: a budget one below the frame-start limit, set at the edge at which FRAME_OPEN falls
        spec = frame()
        probe = FrameSpec(32, 16, 1, rows_per_slice=1, records=spec.records)
        limit = admission_limit(spec, self.dry_run(probe).fb_bound)
        spec.budget = limit - 1
        result = await self.timed_case("REJECT", spec, regs.STATUS_FRAME_OPEN, "FRAME_OPEN")
        self.soft_check(result.rejected, "the model does not reject the REJECT case")

        # FALLBACK: a budget at the limit
        spec = frame()
        spec.budget = limit
        spec.records = probe.records
        await self.frame_case("FALLBACK", spec, "FALLBACK case")

        # CUT_SHORT: the next start-of-frame record closes a frame with MCU positions left
        cut = frame(48, 32)
        cut.records = cut.records[:4]
        follow = frame()
        await self.clear_events()
        results, _ = await self.run_stream([cut, follow])
        self.soft_check(results[0].events["CUT_SHORT"] == 1, "the model does not cut the first frame")
        await self.check_events(clear=False)
        await self.check_bit("CUT_SHORT", 1, "CUT_SHORT case")
        await self.clear_events()

        # FRAME_DONE: a clean frame raises nothing else
        result, _, event = await self.frame_case("FRAME_DONE", frame(16, 16, 3), "FRAME_DONE case", count=1)
        self.soft_check(event == mask_of("FRAME_DONE"), f"a clean frame raises {names_of(event)}")

        # LOSS and AXI_ERR, each alone
        await offer_loss(dut, cycles_now() + 3, frame=0x4321, slice_index=3)
        await ClockCycles(dut.clk, 30)
        self.counts["LOSS"] = [1, 1]
        await self.check_events(clear=False)
        await self.check_bit("LOSS", 1, "LOSS case")
        await self.clear_events()
        await offer_response(dut, cycles_now() + 3, bresp=3)
        await ClockCycles(dut.clk, 5)
        self.counts["AXI_ERR"] = [1, 1]
        await self.check_events(clear=False)
        await self.check_bit("AXI_ERR", 1, "AXI_ERR case")
        await self.clear_events()

        # BUILD_DONE: an adaptive frame, set at the edge at which BUILD_BUSY falls, then a second one that leaves a
        # built set pending
        await self.timed_case("BUILD_DONE", frame(48, 32, adapt=1), regs.STATUS_BUILD_BUSY, "BUILD_BUSY")
        await self.run_frame(frame(48, 32, adapt=1), label="second adaptive frame")
        await ClockCycles(dut.clk, 200)
        await self.wait_quiet()
        await self.clear_events()

        # PARITY: every code word of the pending half loses its parity, so the first look-up fails
        self.soft_check(self.encoder.set_pending, "the model has no pending set to corrupt")
        half = self.encoder.pending.name[-1]
        spec = frame(48, 32, adapt=1)
        trial = self.dry_run(spec)
        target = (0, abs(int(trial.quantized[0][0][0])).bit_length())
        flipped = 0
        for path, memory in find_code_table(dut):
            if f"[{half}]" in path:
                for index in range(len(memory)):
                    memory[index].value = int(memory[index].value) ^ 1
                    flipped += 1
        self.soft_check(flipped, f"no code table words of half {half}")
        result, _, _ = await self.frame_case("PARITY", spec, "PARITY case", count=1, parity_fail=target)
        self.soft_check(result.aborted, "the model does not end the PARITY case")
        self.final_check()


@pyuvm.test()
class EventsMeeting(EventChecks, CornerTest):
    """SHORT_REC, LOSS and AXI_ERR set at one edge, with an EVENT clear or a counter write completing there."""

    watchdog_cycles = 300_000

    async def short_at(self, request, label):
        """Drive the second record of a three-MCU frame by hand so that its TLAST beat is taken at edge a and
        SHORT_REC is set at a + 1, where a loss report and an error response are transferred and request completes.

        Returns (planned edge a, acceptance edges) so the caller can see whether the plan held.
        """
        dut = self.dut
        spec = FrameSpec(48, 16, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=self.banks()[0])
        damaged = short(spec.records[1], 10)
        spec.records = [spec.records[0], damaged, spec.records[2]]
        await self.program_frame(spec)
        result = self.predict(spec)
        self.scoreboard.expect(result.packets, label)
        first = len(self.bs.packets)
        self.rec.send_beats(beat_stream(spec.records[:1]))
        await self.rec.idle()
        await ClockCycles(dut.clk, 40)

        # the header and sample beats back to back, the TLAST beat at edge a
        beats = damaged.beats
        start = cycles_now() + 6
        last_edge = start + len(beats) - 1
        cause = last_edge + 1
        tasks = [cocotb.start_soon(offer_loss(dut, cause, frame=0x7777)),
                 cocotb.start_soon(offer_response(dut, cause))]
        write = cocotb.start_soon(apb_transfer(dut, cause - 2, request[0], True, request[1]))
        taken = []
        await at_edge(dut, start - 1)
        for index, beat in enumerate(beats):
            dut.rec_tdata.value = beat
            dut.rec_tlast.value = int(index == len(beats) - 1)
            dut.rec_tvalid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if dut.rec_tready.value == 1:
                    taken.append(cycles_now())
                    break
        dut.rec_tvalid.value = 0
        dut.rec_tlast.value = 0
        side = [await task for task in tasks]
        completed, _, error = await write
        self.soft_check(not error, f"{label}: the write completed with PSLVERR")
        planned = taken[-1] == last_edge and side == [cause, cause] and completed == cause
        self.soft_check(planned, f"{label}: TLAST beat taken at {taken[-1]} (planned {last_edge}), loss and response "
                        f"at {side}, write at {completed}, planned {cause}")
        self.rec.send_beats(beat_stream(spec.records[2:]))
        await self.finish_frame(result, first)
        self.check_stream(result, first, label)
        self.counts["LOSS"] = [self.counts["LOSS"][0] + 1, self.counts["LOSS"][1] + 1]
        self.counts["AXI_ERR"] = [self.counts["AXI_ERR"][0] + 1, self.counts["AXI_ERR"][1] + 1]
        self.soft_check(result.events["SHORT_REC"] == 1, f"{label}: the model counts {result.events['SHORT_REC']} "
                        "SHORT_REC")
        return planned

    async def body(self):
        await self.program_qt([self.banks()[0], self.banks()[0]])
        self.bs.set_backpressure("none")
        three = mask_of("SHORT_REC", "LOSS", "AXI_ERR")

        # a read that completes at edge c returns the value held after edge c - 2, so it sees a loss report
        # transferred at edge t from c = t + 2 on
        dut = self.dut
        for offset in (0, 1, 2, 3):
            await self.clear_events()
            cause = cycles_now() + 8
            loss = cocotb.start_soon(offer_loss(dut, cause, frame=0x6000))
            read = cocotb.start_soon(apb_transfer(dut, cause + offset - 2, cnt("LOSS")))
            self.soft_check(await loss == cause, "the loss report missed its edge")
            completed, value, _ = await read
            wanted = int(offset >= 2)
            self.soft_check(completed == cause + offset and value == wanted,
                            f"CNT_LOSS read completing {completed - cause:+d} from the report's transfer returns "
                            f"{value}, expected {wanted}")
            self.counts["LOSS"] = [1, 1]
            await self.check_events()

        # three events at one edge, nothing else requested: each is set and counted once
        await self.clear_events()
        await self.short_at((regs.IRQ_EN, 0), "three events at one edge")
        event = await self.read_reg(regs.EVENT)
        self.soft_check(event & three == three, f"three events at one edge leave {names_of(event)}")
        for name in ("SHORT_REC", "LOSS", "AXI_ERR"):
            seen = await self.read_reg(cnt(name))
            self.soft_check(seen == 1, f"CNT_{name} reads {seen} after three events at one edge")
        await self.check_events()

        # an EVENT clear of every bit at that edge: the three stay set, FRAME_DONE comes later
        await self.clear_events()
        await self.short_at((regs.EVENT, ALL_EVENTS), "EVENT cleared at the edge of three events")
        event = await self.read_reg(regs.EVENT)
        self.soft_check(event & three == three, f"an EVENT clear at the set edge leaves {names_of(event)}")
        await self.check_events()

        # a write to CNT_SHORT_REC at the edge of its event reads 1, and the other counters count on
        for name in ("SHORT_REC", "LOSS", "AXI_ERR"):
            await self.clear_events()
            await self.write_reg(cnt(name), 0)
            await self.short_at((cnt(name), 0xFFFFFFFF), f"CNT_{name} written at the edge of its event")
            seen = await self.read_reg(cnt(name))
            self.soft_check(seen == 1, f"CNT_{name} written in the cycle of its event reads {seen}, expected 1")
            await self.check_events()
        self.final_check()


class LinkEventTest(EventChecks, LinkTest):
    def build_phase(self):
        super().build_phase()
        self.failures = []


@pyuvm.test()
class LossEvents(LinkEventTest):
    """LOSS_ERR and LOSS_INTRA from reports on an accepted link frame, a JPEG frame and a frame not yet started."""

    watchdog_cycles = 600_000

    async def report(self, frame, slice_index, header, label, raised, intra_lost=0):
        """One report with irq_o watching the events it must raise; returns STATUS after it.

        intra_lost is what STATUS.INTRA_REQ and STATUS.LOST_HDR must read after a report that raises no LOSS_INTRA.
        """
        dut = self.dut
        await self.clear_events()
        await self.write_reg(regs.IRQ_EN, mask_of("LOSS_ERR", "LOSS_INTRA"))
        rise = cocotb.start_soon(self.first_irq(200))
        cause = cycles_now() + 4
        busy_read = cocotb.start_soon(apb_transfer(dut, cause, regs.STATUS))
        transferred = await offer_loss(dut, cause, frame=frame, slice_index=slice_index, header=header)
        completed, busy, _ = await busy_read
        self.soft_check(transferred == cause and completed == cause + 2 and busy & STATUS_LOSS_BUSY,
                        f"{label}: STATUS read completing at edge {completed - cause:+d} from the report's transfer at "
                        f"{transferred - cause:+d} reads 0x{busy:03x}, LOSS_BUSY must be 1 from the transfer on")
        seen = await rise
        self.delay = None
        if seen is not None:
            self.delay = seen - 2 - transferred
            self.logger.info(f"{label}: report at edge {transferred}, event set at {seen - 2}")
        await ClockCycles(dut.clk, 30)
        await self.write_reg(regs.IRQ_EN, 0)
        event = await self.read_reg(regs.EVENT)
        wanted = mask_of("LOSS", *raised)
        self.soft_check(event == wanted, f"{label}: EVENT {names_of(event)}, expected {names_of(wanted)}")
        if raised:
            # taken in the cycle after the transfer and widened within 16 cycles
            self.soft_check(seen is not None and transferred < seen - 2 <= transferred + 17,
                            f"{label}: report at edge {transferred}, irq_o first high at {seen}, so the event is set "
                            f"at {None if seen is None else seen - 2}, past 17 edges after the transfer")
        else:
            self.soft_check(seen is None, f"{label}: irq_o rose with only LOSS_ERR and LOSS_INTRA enabled")
        for name in ("LOSS",) + tuple(raised):
            await self.check_bit(name, 1, label)
        for name in ("LOSS_ERR", "LOSS_INTRA"):
            if name not in raised:
                count = await self.read_reg(cnt(name))
                self.soft_check(count == 0, f"{label}: CNT_{name} reads {count}")
        status = await self.status()
        self.soft_check(not status & STATUS_LOSS_BUSY, f"{label}: STATUS.LOSS_BUSY still 1 30 cycles after it")
        if "LOSS_INTRA" not in raised:
            self.soft_check(status & (regs.STATUS_INTRA_REQ | STATUS_LOST_HDR) == intra_lost,
                            f"{label}: STATUS 0x{status:03x}, INTRA_REQ and LOST_HDR must read "
                            f"0x{intra_lost:03x}")
        self.soft_check(not status & ~RO_FIELDS[regs.STATUS], f"{label}: STATUS reserved bits in 0x{status:08x}")
        await self.clear_events()
        return status

    async def body(self):
        banks = link_banks(70, 70)
        width, height = 48, 32
        self.layout = layout_for(3, 2, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(2, 1), fresh=1)
        await self.program_qt(banks)
        self.backpressure("random", seed=300)

        # after reset the history is empty, so a report has no outcome but LOSS
        await self.report(5, 0, 1, "report with an empty history", (), intra_lost=regs.STATUS_INTRA_REQ)

        spec = LinkSpec(width, height, scene.frame(0), layout=self.layout)
        self.build_records(spec)
        outcome = await self.link_frame(spec, "intra link frame")
        await self.check_events()
        number = outcome.result.frame_num
        self.soft_check(await self.read_reg(regs.FRAME_NUM) == number, "FRAME_NUM is not the link frame's number")

        # a slice report on the current frame only marks pending rows
        await self.report(number, 1, 0, "slice report on the current frame", ())
        await self.report((number + 1) & 0xFFFF, 0, 0, "report on a frame not yet started", ("LOSS_ERR",))
        delay = self.delay

        # an EVENT clear and a counter write around the measured set edge of LOSS_ERR
        for request, name in ((regs.EVENT, "EVENT clear"), (cnt("LOSS_ERR"), "CNT_LOSS_ERR write")):
            for offset in (-1, 0, 1):
                if delay is None:
                    break
                await self.clear_events()
                cause = cycles_now() + 6
                loss = cocotb.start_soon(offer_loss(self.dut, cause, frame=(number + 1) & 0xFFFF))
                write = cocotb.start_soon(apb_transfer(self.dut, cause + delay + offset - 2, request, True,
                                                       mask_of("LOSS_ERR") if request == regs.EVENT else 0))
                self.soft_check(await loss == cause, "the loss report missed its edge")
                completed, _, _ = await write
                self.soft_check(completed == cause + delay + offset, f"{name} completed at {completed}, planned "
                                f"{cause + delay + offset}")
                await ClockCycles(self.dut.clk, 30)
                event = await self.read_reg(regs.EVENT)
                count = await self.read_reg(cnt("LOSS_ERR"))
                label = f"{name} {completed - cause - delay:+d} from the set edge of LOSS_ERR"
                if request == regs.EVENT:
                    self.soft_check(bool(event & mask_of("LOSS_ERR")) == (offset <= 0),
                                    f"{label} leaves EVENT {names_of(event)}")
                else:
                    self.soft_check(count == int(offset <= 0), f"{label}: CNT_LOSS_ERR reads {count}")
        await self.clear_events()
        await self.report((number + 0x8000) & 0xFFFF, 0, 1, "header report 2^15 frames ahead", ("LOSS_ERR",))
        await self.report(number, 2, 0, "slice report past the frame", ("LOSS_ERR",))

        # a JPEG frame after it, then a report that names the JPEG frame
        jpeg = FrameSpec(16, 16, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        result, _ = await self.run_frame(jpeg, label="JPEG frame between link frames")
        await self.check_events()
        await self.report(result.frame_num, 0, 0, "report on a JPEG frame", ("LOSS_ERR",))

        # a header report on the current link frame raises the intra request and the lost-header rule
        status = await self.report(number, 0, 1, "header report on the last link frame", ("LOSS_INTRA",))
        self.soft_check(status & regs.STATUS_INTRA_REQ and status & STATUS_LOST_HDR,
                        f"STATUS 0x{status:08x} after a header report on the last link frame, INTRA_REQ and LOST_HDR "
                        "must be 1")
        self.final_check()


@pyuvm.test()
class ResetFirstCycle(LinkEventTest):
    """A reset alone in mid-traffic in each mode, then a transfer on every port in the first cycle it can complete."""

    env_class = SlaveResetEnv
    watchdog_cycles = 1_500_000

    async def mid_traffic(self, mode, banks, scene):
        """Start a frame of the mode with traffic on every port; returns once packets have left and records wait."""
        dut = self.dut
        self.loss.send([LossReport(index & 0xFFFF, index % 3, 0) for index in range(3000)])
        before = len(self.bs.packets)
        if mode == "JPEG":
            spec = FrameSpec(64, 48, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
            await self.program_frame(spec)
            result = self.predict(spec)
            self.scoreboard.expect(result.packets, "JPEG frame cut by reset")
            self.rec.set_gaps("random")
            self.bs.set_backpressure("random")
            self.rec.send_beats(beat_stream(spec.records))
        else:
            spec = LinkSpec(64, 48, scene.frame(1), layout=self.layout)
            self.build_records(spec)
            await self.program_link(spec)
            plan = self.plan_frame(spec, "link frame cut by reset", None)
            self.backpressure("random", seed=410)
            self.rec.send_beats(beat_stream(spec.records))
        await self.bs.wait_packets(before + 2)
        for _ in range(2000):
            await RisingEdge(dut.clk)
            writing = mode == "JPEG" or self.store.outstanding > 0 or dut.axi_awvalid.value == 1
            if writing and not self.rec.source.idle() and dut.bs_tvalid.value == 1:
                break
        self.soft_check(not self.rec.source.idle(), f"{mode}: records stopped before the reset")
        if mode == "link":
            self.soft_check(self.store.outstanding or dut.axi_awvalid.value == 1,
                            "link: no burst in flight at the reset")
            return plan.result.frame_num
        return result.frame_num

    async def reset_round(self, mode, request, banks, scene):
        dut = self.dut
        label = f"{mode} reset"
        named = await self.mid_traffic(mode, banks, scene)

        # reset alone, with the frame store reset beside it
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.apb.restart()
        self.rec.clear()
        self.loss.clear()
        self.store.reset_slave(True)
        await ClockCycles(dut.clk, 3)
        self.store.reset_slave(False)
        self.store.flush()
        self.scoreboard.flush()
        dut.rec_tvalid.value = 0
        dut.loss_valid.value = 0
        dut.bs_tready.value = 1
        release = await self.release_reset()

        # every port in the first cycle it can complete: APB, record, loss report and write response at edge 259
        probe = header_beat(0, 0, True)
        tasks = {
            "APB": cocotb.start_soon(apb_transfer(dut, release + FIRST_EDGE - 2, request[0], True, request[1])),
            "record": cocotb.start_soon(offer_record_beat(dut, release + FIRST_EDGE, probe)),
            "loss": cocotb.start_soon(offer_loss(dut, release + FIRST_EDGE, frame=named, slice_index=0, header=1)),
            "B": cocotb.start_soon(offer_response(dut, release + FIRST_EDGE)),
        }
        edges = {}
        for port, task in tasks.items():
            value = await task
            edges[port] = (value[0] if port == "APB" else value) - release
            if port == "APB":
                self.soft_check(not value[2], f"{label}: the APB write at edge 259 completed with PSLVERR")
        self.logger.info(f"{label}: first transfers at edges {edges}")
        for port, edge in edges.items():
            self.soft_check(edge == FIRST_EDGE, f"{label}: {port} transfer completes at edge {edge}, expected 259")

        # the probe record's frame runs on reset registers and is rejected for its size of 0
        self.finish_probe()
        await self.rec.idle()
        await ClockCycles(dut.clk, 60)
        self.fresh_model()
        self.probe_model(chroma=0)
        self.counts["LOSS"] = [1, 1]
        self.counts["AXI_ERR"] = [1, 1]
        status = await self.status()
        self.soft_check(status == 0x81, f"{label}: STATUS 0x{status:08x} after the probes, expected 0x81")
        for addr, (name, access, reset, _) in sorted(LISTED.items()):
            if access == RW:
                seen = await self.read_reg(addr)
                self.soft_check(seen == reset, f"{label}: {name} reads 0x{seen:08x} after the reset")
        self.soft_check(await self.read_reg(regs.FRAME_NUM) == 0, f"{label}: FRAME_NUM is not 0")
        for name in ("LOSS_ERR", "LOSS_INTRA"):
            count = await self.read_reg(cnt(name))
            self.soft_check(count == 0, f"{label}: CNT_{name} reads {count}, a reset empties the frame history")
        event = await self.read_reg(regs.EVENT)
        wanted = mask_of("LOSS", "AXI_ERR", "REJECT")
        self.soft_check(event & wanted == wanted and not event & mask_of("LOSS_ERR", "LOSS_INTRA"),
                        f"{label}: EVENT {names_of(event)}, expected LOSS AXI_ERR REJECT and no LOSS_ERR or LOSS_INTRA")
        await self.check_events()

    async def body(self):
        banks = link_banks(70, 70)
        self.layout = layout_for(4, 3, self.rng)
        scene = LinkScene(64, 48, self.np_rng, pan=(2, 1), fresh=1)
        await self.program_qt(banks)

        # a link frame in the history, which the reset must empty
        self.backpressure("random", seed=400)
        spec = LinkSpec(64, 48, scene.frame(0), layout=self.layout)
        self.build_records(spec)
        await self.link_frame(spec, "link frame before the resets")
        await self.check_events()

        for mode, request in (("JPEG", (regs.EVENT, ALL_EVENTS)), ("link", (cnt("LOSS"), 0))):
            await self.reset_round(mode, request, banks, scene)

            # the mode runs clean afterwards from frame 1
            await self.program_qt(banks)
            self.backpressure("random", seed=420)
            if mode == "JPEG":
                spec = FrameSpec(48, 32, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
                result, _ = await self.run_frame(spec, label="JPEG frame after the reset")
            else:
                spec = LinkSpec(64, 48, scene.frame(2), layout=self.layout)
                self.build_records(spec)
                result = (await self.link_frame(spec, "link frame after the reset")).result
                self.soft_check(result.intra_frame, "the first link frame after the reset is not intra")
            self.soft_check(result.frame_num == 1, f"{mode}: the frame after the probe is number {result.frame_num}")
            await self.check_events()
        self.final_check()

    def finish_probe(self):
        samples = [0x40 * 0x01010101010101010101010101010101] * 4
        self.rec.send_beats([(beat, index == len(samples) - 1) for index, beat in enumerate(samples)])

    def probe_model(self, chroma):
        record = Record(0, 0, True, [header_beat(0, 0, True)] + [0x40 * 0x01010101010101010101010101010101] * 4, 4)
        result = self.predict(FrameSpec(0, 0, chroma, rows_per_slice=0, records=[record]))
        self.soft_check(result.rejected, "the model accepts the probe frame")
        return result

    async def release_reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        return cycles_now()
