"""Frame numbers, rejected adaptive frames, the loss-report queue, late slice reports widened short of the last
row, and misplaced records of the wrong length."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from venc_agents import cycles_now
from venc_env import FrameSpec, regs
from venc_link import LinkScene, LinkSpec, LinkTest, layout_for, link_banks, mb_grid
from venc_recovery import RecoveryTest, SceneTest, row_readers, slice_report
from jv_model.records import overlong, record_at, short

BUILD_LIMIT = 40_000
# a table build keeps STATUS.BUILD_BUSY high far longer than this
BUILD_WATCH = 3_000
QUEUE_ENTRIES = 4


def frame_of(tuser):
    return (tuser >> 4) & 0xFFFF


def header_only(record):
    return short(record, len(record.beats) - 1)


def moved(record, mcu_x, mcu_y):
    return record_at(record, mcu_x, mcu_y, sof=False)


class RulesTest(LinkTest):
    """Both QT banks at link-legal entries, every event as an interrupt, and a small link scene."""

    async def prepare(self, pauses="random", seed=1):
        self.banks = link_banks(70, 70)
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt(self.banks)
        self.backpressure(pauses, seed=seed)
        self.scene = LinkScene(32, 32, self.np_rng, pan=(1, 0), fresh=1)
        self.layout = layout_for(*mb_grid(32, 32), self.rng)
        self.scene_frames = 0

    async def send_jpeg(self, label, adapt=0, rejected=False):
        """A 4:2:0 JPEG frame of 2 MCUs, rejected for a slice height of 0; returns (result, packets)."""
        spec = FrameSpec(32, 16, 1, rows_per_slice=0 if rejected else 1, adapt=adapt, content="random",
                         rng=self.np_rng, qtables=self.banks[0])
        result, first = await self.run_frame(spec, label=label)
        assert result.rejected == rejected, f"{label}: the model's verdict is not the intended one"
        return result, self.bs.packets[first:first + len(result.packets)]

    async def send_link(self, label, adapt=0, rejected=False):
        """A link frame of 2 x 2 MBs from the scene, rejected for a budget of 0; returns (result, packets)."""
        spec = LinkSpec(32, 32, self.scene.frame(self.scene_frames), adapt=adapt, layout=self.layout,
                        budget=0 if rejected else 0xFFFFFFFF)
        self.scene_frames += 1
        self.build_records(spec)
        outcome = await self.link_frame(spec, label)
        result = outcome.result
        assert result.rejected == rejected, f"{label}: the model's verdict is not the intended one"
        return result, self.bs.packets[outcome.first:outcome.first + len(result.packets)]

    def rule_events(self, result, label, events):
        wanted = {name: events.get(name, 0) for name in ("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC")}
        seen = {name: result.events[name] for name in wanted}
        assert seen == wanted, f"{label}: the model raises {seen}, the rule {wanted}"

    async def link_case(self, label, damage, shapes, events):
        """A link frame of the scene whose records damage(good, columns, rows) rearranges, with the model's slices
        and record events held to the ones that the rules give."""
        spec = LinkSpec(self.scene.width, self.scene.height, self.scene.frame(self.scene_frames), layout=self.layout)
        self.scene_frames += 1
        self.build_records(spec)
        spec.records = damage(spec.records, *spec.grid())
        outcome = await self.link_frame(spec, label)
        result = outcome.result
        seen = [(item.kind, item.coded) for item in result.slices]
        assert seen == shapes, f"{label}: the model's slices {seen}, expected {shapes}"
        self.rule_events(result, label, events)
        await self.check_events()


@pyuvm.test()
class FrameNumbers(RulesTest):
    """The first frame after reset is frame 0, and FRAME_NUM advances at every frame start, JPEG and rejected
    frames included (interface manual, FRAME_NUM and TUSER)."""

    watchdog_cycles = 1_500_000

    async def numbered(self, kind, number):
        label = f"{kind} frame {number}"
        rejected = kind.startswith("rejected")
        if kind.endswith("JPEG"):
            result, packets = await self.send_jpeg(label, rejected=rejected)
        else:
            result, packets = await self.send_link(label, rejected=rejected)
        assert result.frame_num == number, f"{label}: the model numbers the frame {result.frame_num}"
        assert bool(packets) != rejected, f"{label}: {len(packets)} packets"
        frames = [frame_of(packet.tuser) for packet in packets]
        assert frames == [number] * len(packets), f"{label}: TUSER frame numbers {frames}, expected {number}"
        if kind == "link":
            fields = [int.from_bytes(packet.data[3:5], "big") for packet in packets]
            assert fields == [number] * len(packets), f"{label}: packet frame numbers {fields}, expected {number}"
        frame_num = await self.read_reg(regs.FRAME_NUM)
        assert frame_num == number, f"{label}: FRAME_NUM {frame_num}, expected {number}"
        event = await self.check_events()
        assert bool(event & regs.event_mask("REJECT")) == rejected, f"{label}: EVENT.REJECT"

    async def body(self):
        await self.prepare(seed=500)
        frame_num = await self.read_reg(regs.FRAME_NUM)
        assert frame_num == 0, f"FRAME_NUM {frame_num} after reset"
        for number, kind in enumerate(("JPEG", "rejected JPEG", "link", "rejected link", "JPEG", "link")):
            await self.numbered(kind, number)

        await self.reset()
        self.fresh_model()
        await self.prepare(seed=501)
        for number, kind in enumerate(("link", "rejected link", "JPEG", "link")):
            await self.numbered(kind, number)


@pyuvm.test()
class RejectedAdaptiveFrames(RulesTest):
    """A rejected frame with CTRL.ADAPT set counts nothing and starts no build, in either mode, with and without
    a set pending (specification, section "Huffman tables")."""

    watchdog_cycles = 1_500_000

    async def sets(self, label, cur_set, pending, build_cycles=None):
        """STATUS.CUR_SET and SET_PENDING as the rule gives them, the model agreeing; returns BUILD_CYCLES."""
        assert (self.encoder.cur_set, self.encoder.set_pending) == (cur_set, pending), \
            f"{label}: the model has set {self.encoder.cur_set} current, pending {self.encoder.set_pending}"
        status = regs.status_fields(await self.status())
        assert (status["cur_set"], status["set_pending"]) == (cur_set, pending), \
            f"{label}: STATUS.CUR_SET {status['cur_set']} SET_PENDING {int(status['set_pending'])}, expected " \
            f"{cur_set} and {int(pending)}"
        cycles = await self.read_reg(regs.BUILD_CYCLES)
        if build_cycles is None:
            assert 0 < cycles < BUILD_LIMIT, f"{label}: BUILD_CYCLES {cycles} after a build"
        else:
            assert cycles == build_cycles, f"{label}: BUILD_CYCLES {cycles}, {build_cycles} before the frame"
        return cycles

    async def no_build(self, label):
        start = cycles_now()
        while cycles_now() - start < BUILD_WATCH:
            status = await self.status()
            assert not status & regs.STATUS_BUILD_BUSY, \
                f"{label}: STATUS.BUILD_BUSY {cycles_now() - start} cycles after the rejected frame's records"

    async def rejected(self, mode, label):
        if mode == "JPEG":
            await self.send_jpeg(label, adapt=1, rejected=True)
        else:
            await self.send_link(label, adapt=1, rejected=True)
        await self.no_build(label)
        event = await self.check_events()
        assert event & regs.event_mask("REJECT"), f"{label}: EVENT.REJECT clear"
        assert not event & regs.event_mask("BUILD_DONE"), f"{label}: EVENT.BUILD_DONE set"

    async def built(self, mode, label):
        if mode == "JPEG":
            result, _ = await self.send_jpeg(label, adapt=1)
        else:
            result, _ = await self.send_link(label, adapt=1)
        event = await self.check_events()
        assert event & regs.event_mask("BUILD_DONE"), f"{label}: EVENT.BUILD_DONE clear"
        return result

    async def body(self):
        await self.prepare(seed=510)
        default, half0, half1 = regs.CUR_SET_DEFAULT, regs.CUR_SET_HALF0, regs.CUR_SET_HALF1

        # nothing pending: the rejected frame leaves the default set and no build
        await self.rejected("JPEG", "adaptive JPEG frame rejected after reset")
        cycles = await self.sets("after the first rejection", default, False, 0)
        result = await self.built("JPEG", "adaptive JPEG frame after the rejection")
        assert result.table_set.name == "default", "the model codes the frame after the rejection on a built set"
        cycles = await self.sets("after the first build", default, True)

        # the pending set is installed by the rejected frame, which builds nothing
        await self.rejected("JPEG", "adaptive JPEG frame rejected with a set pending")
        await self.sets("after the JPEG rejection", half0, False, cycles)
        await self.built("JPEG", "adaptive JPEG frame on the installed set")
        cycles = await self.sets("after the second build", half0, True)

        await self.rejected("link", "adaptive link frame rejected with a set pending")
        await self.sets("after the link rejection", half1, False, cycles)
        await self.built("link", "adaptive link frame on the installed set")
        cycles = await self.sets("after the third build", half1, True)

        # each build holds the counts of its own frame alone, so the sets installed next follow the model
        await self.rejected("link", "adaptive link frame rejected after the third build")
        await self.sets("after the second link rejection", half0, False, cycles)
        result = await self.built("link", "adaptive link frame after the second link rejection")
        assert result.set_id == 3 and result.lengths_carried, "the model's link header does not carry set 3"
        await self.sets("after the fourth build", half0, True)
        result = await self.built("JPEG", "adaptive JPEG frame installing the fourth build")
        assert result.set_id == 4, f"the model codes set {result.set_id}"
        await self.sets("after the fifth build", half1, True)


@pyuvm.test()
class LossQueueCapacity(RecoveryTest):
    """From idle, five loss reports are taken back to back, and a sixth waits until the first widening has ended
    and the next report has left the queue (interface manual, section "Loss reports")."""

    watchdog_cycles = 600_000

    async def back_to_back(self, reports, label):
        """The reports with valid held high from the next edge; returns their transfer edges."""
        await RisingEdge(self.dut.clk)
        offered = cycles_now()
        edges = await self.port.stream(reports)
        self.logger.info(f"{label}: transfers at edges {[edge - offered for edge in edges]} after the offer")
        wanted = [offered + 1 + index for index in range(QUEUE_ENTRIES + 1)]
        assert edges[:QUEUE_ENTRIES + 1] == wanted, \
            f"{label}: transfers at edges {[edge - offered for edge in edges]} after the offer, the first five " \
            "must be 1 to 5"
        for report in reports:
            self.take_between(report, label)
        await self.wait_loss_idle(label)
        await self.check_loss(label)
        return edges

    async def body(self):
        await self.start(quality=70, pauses="none", seed=520)
        await self.back_to_back([slice_report(0, index) for index in range(QUEUE_ENTRIES + 2)],
                                "reports with an empty history")

        scene = LinkScene(32, 32, self.np_rng, pan=(1, 0), fresh=1)
        spec = LinkSpec(32, 32, scene.frame(0), layout=layout_for(2, 2, self.rng))
        self.build_records(spec)
        await self.recovery_frame(spec, "intra frame")
        await self.check_loss("intra frame")

        # every report names a frame not yet started and sets LOSS_ERR at the edge that ends its widening
        label = "reports on a frame not yet started"
        future = (self.rules.frame_num + 1) & 0xFFFF
        await self.write_reg(regs.IRQ_EN, regs.event_mask("LOSS_ERR"))
        rise = cocotb.start_soon(self.first_irq(400))
        edges = await self.back_to_back([slice_report(future, 0)] * (QUEUE_ENTRIES + 2), label)
        seen = await rise
        assert seen is not None, f"{label}: irq_o never rose for LOSS_ERR"
        # irq_o is high from one edge after EVENT, and the monitors see an edge's inputs at the next one
        ended = seen - 2
        self.logger.info(f"{label}: first widening ended {ended - edges[0]} edges after the first transfer, sixth "
                         f"transfer {edges[-1] - edges[0]} edges after it")
        assert edges[0] < ended <= edges[0] + 17, \
            f"{label}: the first widening ended {ended - edges[0]} edges after its transfer"
        # the next report is taken no earlier than the second cycle after that edge, and the full queue is closed
        # until then
        assert edges[-1] >= ended + 2, \
            f"{label}: the sixth report transferred {edges[-1] - ended} edges after the first widening ended, " \
            "while the queue held four reports"
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)


@pyuvm.test()
class DiscardedRecordLengths(RulesTest):
    """A record discarded behind P, outside the frame or, in the link mode, ahead inside the open slice raises ORDER
    alone whatever its length, and a record taken at its own address after a gap is checked for its length as at P
    (specification, sections "Errors" and "Errors in the link mode")."""

    watchdog_cycles = 1_500_000

    async def jpeg_case(self):
        label = "JPEG 4:2:0, 4 x 3 MCUs"
        spec = FrameSpec(64, 48, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=self.banks[0])
        good = spec.records
        columns, rows = spec.mcu_grid()
        spec.records = [
            good[0], good[1],
            moved(short(good[0], 10), 0, 0), moved(overlong(good[1], 3), 1, 0),
            moved(header_only(good[0]), 0, 0),
            good[2],
            moved(short(good[3], 1), columns, 0), moved(overlong(good[3], 2), 0, rows),
            good[3],
            short(good[5], 7), good[6], overlong(good[8], 1), good[9], header_only(good[11]),
        ]
        result, first = await self.run_frame(spec, label=label)
        self.rule_events(result, label, {"ORDER": 8, "SHORT_REC": 2, "LONG_REC": 1})
        fills = [index for index, kind in enumerate(result.mcu_kinds) if kind == "fill"]
        assert fills == [4, 5, 7, 8, 10, 11], f"{label}: the model fills MCUs {fills}"
        await self.check_events()

    async def body(self):
        await self.prepare(seed=530)
        await self.jpeg_case()

        # 3 x 4 MBs, one row per slice: slices 0-2, 3-5, 6-8 and 9-11
        self.scene = LinkScene(48, 64, self.np_rng, pan=(1, 0), fresh=1)
        self.layout = layout_for(3, 4, self.rng)
        await self.link_case(
            "link, discarded records of every length, short after a gap",
            lambda good, columns, rows: [
                good[0], good[1],
                moved(short(good[0], 30), 0, 0), moved(overlong(good[1], 2), columns, 0),
                good[2],
                moved(header_only(good[2]), 0, rows), short(good[6], 20),
                moved(overlong(good[3], 1), 0, 1), good[9], overlong(good[11], 2),
            ],
            [("whole", 3), ("empty", 0), ("empty", 0), ("ended", 1)],
            {"ORDER": 6, "SHORT_REC": 1})
        await self.link_case(
            "link, overlong after a gap",
            lambda good, columns, rows: [
                good[0], good[1], good[2],
                moved(overlong(good[0], 3), 0, 0), overlong(good[6], 2),
                moved(header_only(good[1]), columns, 3), good[9], good[10], good[11],
            ],
            [("whole", 3), ("empty", 0), ("empty", 0), ("whole", 3)],
            {"ORDER": 3, "LONG_REC": 1})


@pyuvm.test()
class WideningShortOfLastRow(SceneTest):
    """A lost slice reported two or three link frames late, in frames of five MB rows with one row per slice and a
    vertical range of one row or none, widens through every later frame to rows that end above the frame's last
    row, and the frame after the report makes the receiver match (specification, section "Widening")."""

    watchdog_cycles = 3_000_000

    async def late_report(self, label, vertical, lost_slice, later, cleared, pending):
        """Slice lost_slice lost, later frames, then its report; cleared and pending are the rows A and B."""
        lossy = self.rules.next_frame
        report = slice_report(lossy, lost_slice)
        spec, _ = await self.frame(f"{label}: slice {lost_slice} lost", drops=[lost_slice], vrange=(16, vertical))
        self.must_differ(spec, f"{label}: frame of the loss")
        assert self.reception.reports() == [report], \
            f"{label}: the receiver would send {self.reception.reports()}, expected {report}"
        for index in range(later):
            await self.frame(f"{label}: frame {index + 1} after the loss", vrange=(16, vertical))

        outcome = (await self.report_between([report], f"{label}: report"))[0]
        assert (outcome.kind, outcome.entry) == ("slice", later), \
            f"{label}: the rules place the report as {outcome.kind} on entry {outcome.entry}"
        assert (outcome.cleared, outcome.pending) == (cleared, pending), \
            f"{label}: rows cleared {outcome.cleared} and pending {outcome.pending}, expected {cleared} and {pending}"
        await self.check_loss(f"{label}: report")

        spec, after = await self.frame(f"{label}: frame after the report", vrange=(16, vertical))
        self.must_match(spec, f"{label}: frame after the report")
        # MBs that read the rows below the widened ones tell them from rows clamped to the last row
        _, rows = spec.grid()
        below = [reader for row in range(max(pending) + 1, rows) for reader in row_readers(after.result, row, rows)]
        assert below, f"{label}: no MB of the frame after the report reads a row below {max(pending)}"

    async def body(self):
        await self.start(quality=70, pauses="random", seed=540)
        # every MB moves, so a lost slice shows at the receiver
        self.scene_at(48, 80, pan=(2, 1), roles=("pan",), rows_per_slice=1, vrange=(16, 16))
        await self.frame("intra frame")
        await self.late_report("vertical range 16, two frames late", 16, 0, 2, (0, 1), (0, 1, 2))
        await self.late_report("vertical range 0, three frames late", 0, 1, 3, (1,), (1,))


@pyuvm.test()
class HeaderOnlyAheadInSlice(RulesTest):
    """A header-only record ahead of P in the open slice, away from the slice's first MB, raises ORDER alone and is
    discarded, the slice ends after the MB before P, and the record after it is taken whole (specification,
    sections "Errors" and "Errors in the link mode")."""

    watchdog_cycles = 1_500_000

    async def body(self):
        await self.prepare(seed=550)

        # 3 x 4 MBs, one row per slice, the record at (2, 0) with position 1 dropped
        self.scene = LinkScene(48, 64, self.np_rng, pan=(1, 0), fresh=1)
        self.layout = layout_for(3, 4, self.rng)
        await self.link_case(
            "link, header-only record for position 2 after position 0",
            lambda good, columns, rows: [good[0], header_only(good[2])] + good[3:],
            [("ended", 1), ("whole", 3), ("whole", 3), ("whole", 3)],
            {"ORDER": 1})

        # 4 x 3 MBs, the record at (2, 1) with position 5 dropped and the slice's last record left behind P
        self.scene = LinkScene(64, 48, self.np_rng, pan=(1, 0), fresh=1)
        self.scene_frames = 0
        self.layout = layout_for(4, 3, self.rng)
        await self.link_case(
            "link, header-only record inside slice 1, the slice's last record after it",
            lambda good, columns, rows: good[:5] + [header_only(good[6]), good[7]] + good[8:],
            [("whole", 4), ("ended", 1), ("whole", 4)],
            {"ORDER": 1})
