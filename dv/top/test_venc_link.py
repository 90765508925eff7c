"""Link-mode frames through jv_venc against the model, its decoder and the frame store."""

import copy
import dataclasses

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from venc_agents import cycles_now
from venc_env import FrameSpec, regs
from venc_link import (
    CHROMA_TILE,
    CYCLES_PER_MB_TARGET,
    LUMA_TILE,
    RESP_SLVERR,
    STATUS_INTRA_REQ,
    STATUS_REF_BUF,
    LinkScene,
    LinkSpec,
    LinkTest,
    RefLayout,
    layout_for,
    link_admission_limit,
    link_banks,
    link_fallback_bound,
    mb_grid,
    moved_source,
    noise_planes,
    texture,
)
from test_venc_link_err import LinkErrorTest, RecordErrorTest
from jv_model import huffman, link, records
from jv_model.encoder import extra_bits

LATENCY_LIMIT = 1200


@pyuvm.test()
class LinkSequences(LinkTest):
    """Sequences of four sizes with moving, still and fresh content, backpressure on every port.

    Every frame is compared packet by packet with the model, and the buffer it wrote with the model
    decoder's reconstruction. Over the test every MB type and every intra mode must occur.
    """

    watchdog_cycles = 3_000_000

    SEQUENCES = [
        # width, height, rows per slice, frames, pan, pauses, adapt, lambda
        (48, 32, 1, 4, (2, 1), "random", 0, 256),
        (80, 48, 2, 4, (-3, 2), "bursty", 1, 1024),
        (72, 40, 3, 3, (1, -2), "stall", 0, 64),
        (64, 48, 1, 3, (0, 0), "toggle", 1, 4000),
    ]

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(75, 40)
        await self.program_qt(banks)
        for number, (width, height, rows, count, pan, pauses, adapt, weight) in enumerate(self.SEQUENCES):
            columns, mb_rows = -(-width // 16), -(-height // 16)
            scene = LinkScene(width, height, self.np_rng, pan=pan, fresh=1 + number % 2)
            layout = layout_for(columns, mb_rows, self.rng, spare_stride=number % 2)
            self.backpressure(pauses, seed=10 * number)
            for index in range(count):
                if number == 1 and index == 2:
                    # the reference stays where the previous frame wrote it
                    layout = layout_for(columns, mb_rows, self.rng, spare_stride=2)
                spec = LinkSpec(width, height, scene.frame(index), rows_per_slice=rows, lambda_=weight,
                                adapt=adapt, qbank=index & 1, layout=layout)
                self.build_records(spec)
                if index == count - 1:
                    # last frame of each sequence on a budget between the limit and the unconstrained size
                    largest, fb_bound = self.unconstrained_bits(spec)
                    limit = link_admission_limit(width, height, rows, fb_bound)
                    spec.budget = limit + (max(largest, limit) - limit) * number // 4
                label = f"sequence {number} frame {index} {spec.label()} budget {spec.budget}"
                self.logger.info(label)
                await self.link_frame(spec, label)
                await self.check_events()
        self.logger.info(f"decisions over the test: {self.coverage.summary()}")
        missing = self.coverage.missing()
        assert not missing, f"never decided: {', '.join(missing)} ({self.coverage.summary()})"


@pyuvm.test()
class VectorsPastEdges(LinkTest):
    """Vectors that reach past every frame edge, beyond a whole MB and, once, beyond VRANGE."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(85, 85)
        await self.program_qt(banks)
        self.backpressure("random", seed=3)
        width, height = 64, 48
        columns, rows = 4, 3
        scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
        spec = LinkSpec(width, height, scene.frame(0), rows_per_slice=1, vrange=(48, 40))
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()

        past_edge = 0
        for number, reach in enumerate((7, 13, 40)):
            vectors = {}
            for y in range(rows):
                for x in range(columns):
                    mv_x = -reach if x == 0 else reach + 1 if x == columns - 1 else int(self.rng.randint(-3, 3))
                    mv_y = -reach - 2 if y == 0 else reach - 1 if y == rows - 1 else int(self.rng.randint(-3, 3))
                    vectors[(x, y)] = (mv_x, mv_y)
            if reach == 40:
                vectors[(1, 1)] = (49, 0)
            reference = self.reference_for(spec)
            source = moved_source(reference, vectors, self.np_rng, noise=1)
            spec = LinkSpec(width, height, source, rows_per_slice=1 + number, vrange=(48, 40), lambda_=128,
                            vectors=vectors)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"reach {reach}")
            await self.check_events()
            for index, decision in enumerate(self.decisions(outcome)):
                x, y = index % columns, index // columns
                vector = vectors[(x, y)]
                if decision.kind == "inter":
                    assert tuple(decision.vector) == vector, f"reach {reach} MB ({x}, {y}): vector {decision.vector}"
                    left, top = 16 * x + vector[0], 16 * y + vector[1]
                    past_edge += int(left < 0 or top < 0 or left + 16 > 16 * columns or top + 16 > 16 * rows)
                if vector == (49, 0):
                    assert decision.kind != "inter", f"MB ({x}, {y}) is inter with a vector beyond VRANGE"
        self.logger.info(f"{past_edge} inter MBs with a vector past the frame edge")
        assert past_edge >= 12, f"only {past_edge} inter MBs with a vector past the frame edge"


@pyuvm.test()
class FallbackFromFirstMb(LinkTest):
    """A budget at the frame-start limit on detailed content: every MB of the intra frame is a fallback."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(95, 95)
        await self.program_qt(banks)
        self.backpressure("random", seed=4)
        width, height, rows = 48, 32, 1
        fb_bound = link_fallback_bound(huffman.DEFAULT_SET)
        limit = link_admission_limit(width, height, rows, fb_bound)
        spec = LinkSpec(width, height, noise_planes(width, height, self.np_rng), rows_per_slice=rows, budget=limit)
        self.build_records(spec)
        outcome = await self.link_frame(spec, f"intra frame at the limit {limit}")
        assert outcome.result.fb_bound == fb_bound, f"model F {outcome.result.fb_bound}, expected {fb_bound}"
        kinds = [decision.kind for decision in self.decisions(outcome)]
        assert all(kind == "fallback" for kind in kinds), f"decisions at the limit: {kinds}"
        event = await self.check_events()
        assert event & regs.event_mask("FALLBACK"), "EVENT.FALLBACK clear"

        # a predicted frame at the same limit, from the fallback reconstruction
        spec = LinkSpec(width, height, noise_planes(width, height, self.np_rng), rows_per_slice=rows, budget=limit)
        self.build_records(spec)
        outcome = await self.link_frame(spec, f"predicted frame at the limit {limit}")
        assert self.decisions(outcome)[0].kind in ("fallback", "skip"), "the first MB is neither fallback nor skip"
        await self.check_events()


@pyuvm.test()
class BudgetBelowLimit(LinkTest):
    """A budget one below header plus fallback cost is rejected, and nothing changes; at the limit it passes."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(60, 60)
        await self.program_qt(banks)
        self.backpressure("bursty", seed=5)
        scene = LinkScene(64, 32, self.np_rng, pan=(1, 1))
        for width, height, rows in ((64, 32, 2), (64, 32, 1)):
            limit = link_admission_limit(width, height, rows, link_fallback_bound(huffman.DEFAULT_SET))
            for budget, accepted in ((limit - 1, False), (limit, True), (limit - 1, False), (limit + 5000, True)):
                spec = LinkSpec(width, height, scene.frame(budget % 7), rows_per_slice=rows, budget=budget)
                self.build_records(spec)
                label = f"{spec.label()} budget {budget} (limit {limit})"
                outcome = await self.link_frame(spec, label)
                assert outcome.result.rejected != accepted, f"{label}: the model disagrees with the limit"
                fb_bound = await self.read_reg(regs.FB_BOUND)
                assert fb_bound == outcome.result.fb_bound, f"{label}: FB_BOUND {fb_bound}"
                event = await self.check_events()
                assert bool(event & regs.event_mask("REJECT")) != accepted, f"{label}: EVENT.REJECT"


@pyuvm.test()
class QuantEntryOne(LinkTest):
    """A quantization entry of 1 in either table of the frame's bank rejects the link frame."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(50, 50)
        await self.program_qt(banks)
        self.backpressure("random", seed=6)
        scene = LinkScene(48, 32, self.np_rng)
        cases = [(0, 0, 63, 0, False), (1, 1, 0, 1, False), (1, 1, 0, 0, True), (0, 0, 0, 0, False),
                 (None, 0, 0, 0, True)]
        for number, (bank, table, k, qbank, accepted) in enumerate(cases):
            trial = copy.deepcopy(banks)
            if bank is not None:
                trial[bank][table][k] = 1
            await self.program_qt(trial)
            spec = LinkSpec(48, 32, scene.frame(number), rows_per_slice=1, qbank=qbank)
            self.build_records(spec)
            label = f"entry 1 at bank {bank} table {table} index {k}, frame on bank {qbank}"
            outcome = await self.link_frame(spec, label)
            assert outcome.result.rejected != accepted, f"{label}: the model disagrees"
            event = await self.check_events()
            assert bool(event & regs.event_mask("REJECT")) != accepted, f"{label}: EVENT.REJECT"


@pyuvm.test()
class IntraRequests(LinkTest):
    """The first link frame after reset and after a size change is intra, JPEG frames and rejections leave it."""

    watchdog_cycles = 1_500_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.backpressure("random", seed=7)
        status = await self.status()
        assert status & STATUS_INTRA_REQ, f"STATUS.INTRA_REQ clear after reset: 0x{status:08x}"
        assert not status & STATUS_REF_BUF, f"STATUS.REF_BUF set after reset: 0x{status:08x}"
        small = LinkScene(48, 32, self.np_rng, pan=(1, 0))
        large = LinkScene(64, 48, self.np_rng, pan=(0, 1))

        async def frame(scene, number, label, budget=0xFFFFFFFF, intra=None):
            spec = LinkSpec(scene.width, scene.height, scene.frame(number), rows_per_slice=1, budget=budget)
            self.build_records(spec)
            outcome = await self.link_frame(spec, label)
            await self.check_events()
            if intra is not None and not outcome.result.rejected:
                kinds = {decision.kind for decision in self.decisions(outcome)}
                coded_intra = not kinds & {"skip", "inter"}
                assert coded_intra == intra, f"{label}: decisions {sorted(kinds)}, intra frame expected: {intra}"
            return outcome

        await frame(small, 0, "first frame after reset", intra=True)
        await frame(small, 1, "same size", intra=False)

        jpeg = FrameSpec(40, 24, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        await self.run_frame(jpeg, label="JPEG frame between link frames")
        await self.check_events()
        await frame(small, 2, "after a JPEG frame", intra=False)

        await frame(large, 0, "size change", intra=True)
        limit = link_admission_limit(48, 32, 1, link_fallback_bound(huffman.DEFAULT_SET))
        await frame(small, 3, "size change, rejected", budget=limit - 1)
        await frame(large, 1, "size of the last accepted frame after the rejection", intra=False)

        # reset restarts the request and the buffers
        await self.reset()
        self.fresh_model()
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt(banks)
        status = await self.status()
        assert status & STATUS_INTRA_REQ and not status & STATUS_REF_BUF, f"STATUS after reset 0x{status:08x}"
        await frame(large, 2, "first frame after the second reset", intra=True)
        await frame(large, 3, "same size after the second reset", intra=False)


@pyuvm.test()
class LinkSliceLatency(LinkTest):
    """Cycles from acceptance of a slice's last record to the slice's TLAST, all-nonzero MBs behind a full pipeline."""

    watchdog_cycles = 1_500_000

    async def body(self):
        banks = [[[2] * 64, [2] * 64], [[2] * 64, [2] * 64]]
        await self.program_qt(banks)
        self.no_backpressure()
        worst = (0, "")
        for width, height, rows, adapt in ((48, 32, 1, 0), (16, 48, 1, 0), (32, 32, 1, 1), (48, 32, 2, 1),
                                           (16, 48, 1, 1)):
            for number in range(2):
                spec = LinkSpec(width, height, noise_planes(width, height, self.np_rng), rows_per_slice=rows,
                                lambda_=0, adapt=adapt)
                self.build_records(spec)
                before = len(self.rec.accepted_last)
                label = f"{spec.label()} adapt {adapt} frame {number}"
                outcome = await self.link_frame(spec, label)
                accepted = self.rec.accepted_last[before:]
                assert len(accepted) == len(spec.records), f"{label}: record acceptance count differs"
                end = 0
                for index, count in enumerate(spec.slices()):
                    end += count
                    latency = self.bs.packets[outcome.first + 1 + index].last_cycle - accepted[end - 1]
                    if latency > worst[0]:
                        worst = (latency, f"{label} slice {index}")
                    assert latency <= LATENCY_LIMIT, f"{label} slice {index}: TLAST {latency} cycles after the record"
                await self.check_events()
        self.logger.info(f"worst link slice latency {worst[0]} cycles: {worst[1]}")
        self.metric("link_slice_latency_worst", worst[0], "cycles", LATENCY_LIMIT, "<=")


@pyuvm.test()
class CountedBits(LinkTest):
    """SLICE_BITS against the model over one-slice frames whose decisions keep changing the vector predictor."""

    watchdog_cycles = 1_500_000

    async def body(self):
        banks = link_banks(80, 50)
        await self.program_qt(banks)
        self.backpressure("random", seed=8)
        width, height = 80, 48
        columns, rows = 5, 3
        scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
        spec = LinkSpec(width, height, scene.frame(0), rows_per_slice=rows)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()
        changes = 0
        for number in range(4):
            vectors = {}
            for y in range(rows):
                for x in range(columns):
                    pick = self.rng.random()
                    vectors[(x, y)] = (0, 0) if pick < 0.2 else (self.rng.randint(-4, 4), self.rng.randint(-4, 4))
            reference = self.reference_for(spec)
            source = moved_source(reference, vectors, self.np_rng, noise=3)
            fresh = (self.rng.randrange(columns), self.rng.randrange(rows))
            source["Y"][16 * fresh[1]:16 * fresh[1] + 16, 16 * fresh[0]:16 * fresh[0] + 16] = \
                texture((16, 16), self.np_rng)
            spec = LinkSpec(width, height, source, rows_per_slice=rows, lambda_=(32, 200, 800, 3000)[number],
                            budget=(0xFFFFFFFF, 0xFFFFFFFF, 9000, 6000)[number])
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"vector field {number}")
            await self.check_events()
            previous = None
            for index, decision in enumerate(self.decisions(outcome)):
                if index % columns == 0:
                    previous = (0, 0)
                if decision.kind == "inter":
                    changes += int(tuple(decision.vector) != previous)
                    previous = tuple(decision.vector)
                else:
                    changes += int(previous != (0, 0))
                    previous = (0, 0)
        self.logger.info(f"{changes} changes of the vector predictor")
        assert changes >= 10, f"only {changes} changes of the vector predictor"


@pyuvm.test()
class CyclesPerMb(LinkTest):
    """Cycles per MB of link frames without backpressure, and the 1920x1080 average with the table build.

    A frame's cycles run from the start of its records to its last packet or write response, so they include
    the pipeline's fill and drain. The build after an adaptive frame holds off the next frame, so the figure
    held against the target is the slowest frame's rate here plus BUILD_CYCLES over the MBs of a 1920x1080
    frame. Spread over the 96 MBs of these frames, the build alone would add about 178 cycles per MB.
    """

    watchdog_cycles = 2_000_000

    async def body(self):
        banks = link_banks(75, 75)
        await self.program_qt(banks)
        self.no_backpressure()
        width, height = 256, 96
        columns, rows = mb_grid(width, height)
        scene = LinkScene(width, height, self.np_rng, pan=(2, 1), fresh=2)
        slowest = build = 0
        for number, adapt in enumerate((0, 0, 1, 1)):
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=2, adapt=adapt, lambda_=300)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"frame {number} adapt {adapt}")
            kind = "intra" if outcome.result.intra_frame else "predicted"
            assert outcome.result.intra_frame == (number == 0), f"frame {number} is {kind}"
            cycles = outcome.end - outcome.start
            slowest = max(slowest, cycles / (columns * rows))
            if adapt:
                frame_build = await self.read_reg(regs.BUILD_CYCLES)
                assert frame_build > 0, f"frame {number}: BUILD_CYCLES is 0 after an adaptive frame"
                build = max(build, frame_build)
                cycles += frame_build
            self.logger.info(f"frame {number} {kind}: {outcome.end - outcome.start} cycles, with the build {cycles}")
            self.metric(f"link_cycles_per_mb_{width}x{height}_frame{number}_{kind}_adapt{adapt}",
                        round(cycles / (columns * rows), 1), "cycles")
            await self.check_events()

        full_columns, full_rows = mb_grid(1920, 1080)
        average = slowest + build / (full_columns * full_rows)
        self.metric("link_cycles_per_mb_slowest_frame", round(slowest, 1), "cycles")
        self.metric("link_build_cycles", build, "cycles")
        self.metric("link_cycles_per_mb_1080p_with_build", round(average, 1), "cycles", CYCLES_PER_MB_TARGET, "<=")
        assert average <= CYCLES_PER_MB_TARGET, \
            f"{average:.1f} cycles per MB at 1920x1080 with the table build ({slowest:.1f} per MB plus {build} " \
            f"build cycles over {full_columns * full_rows} MBs), limit {CYCLES_PER_MB_TARGET}"


def checker_planes(width, height, period, inverted):
    """Luma and chroma checkers of 0 and 255, or their inverse."""
    y, x = np.mgrid[0:16 * -(-height // 16), 0:16 * -(-width // 16)]
    luma = np.where((x // period + y // period) % 2 == 0, 0, 255).astype(np.uint8)
    chroma = luma[::2, ::2].copy()
    if inverted:
        luma, chroma = 255 - luma, 255 - chroma
    return {"Y": luma, "Cb": chroma, "Cr": 255 - chroma}


@pyuvm.test()
class ExtremeResiduals(LinkTest):
    """Residuals of plus and minus 255 at quantization entries of 2 decode and match (DR-4)."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[[2] * 64, [2] * 64], [[2] * 64, [3] * 64]]
        await self.program_qt(banks)
        self.backpressure("random", seed=9)
        width, height = 48, 32
        largest = 0
        for number in range(4):
            zero = {(x, y): (0, 0) for y in range(2) for x in range(3)}
            spec = LinkSpec(width, height, checker_planes(width, height, 4, number % 2 == 1), rows_per_slice=1,
                            lambda_=0, qbank=number // 2, vectors=zero)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"checker frame {number}")
            await self.check_events()
            for decision, blocks in zip(self.decisions(outcome), outcome.result.quantized):
                if decision.kind == "inter":
                    largest = max(largest, max(int(np.abs(np.asarray(block)).max()) for block in blocks))
        self.logger.info(f"largest quantized coefficient of an inter MB {largest}")
        assert largest >= 800, f"largest quantized coefficient of an inter MB {largest}, residuals not extreme"


@pyuvm.test()
class LastMbBudget(LinkTest):
    """A budget that exactly fits the slice's MBs, and one bit less, which the last MB's decision absorbs."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(60, 60)
        await self.program_qt(banks)
        self.backpressure("random", seed=10)
        for width, height, rows in ((48, 16, 1), (32, 32, 2)):
            columns, mb_rows = -(-width // 16), -(-height // 16)
            scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
            spec = LinkSpec(width, height, scene.frame(0), rows_per_slice=rows)
            self.build_records(spec)
            await self.link_frame(spec, f"{width}x{height} intra frame")
            await self.check_events()
            for short in (0, 1):
                planes = scene.frame(0)
                last = (columns - 1, mb_rows - 1)
                planes["Y"][16 * last[1]:, 16 * last[0]:] = texture((16, 16), self.np_rng)
                spec = LinkSpec(width, height, planes, rows_per_slice=rows, lambda_=64)
                self.build_records(spec)
                free = self.dry_link(spec, 0xFFFFFFFF)
                spec.budget = 135 + sum(decision.bits for decision in free.decisions) - short
                fitted = self.dry_link(spec, spec.budget)
                kinds = [decision.type_name for decision in fitted.decisions]
                wanted = [decision.type_name for decision in free.decisions]
                assert kinds[:-1] == wanted[:-1], f"{kinds} at budget {spec.budget}, {wanted} without a budget"
                assert (kinds[-1] == wanted[-1]) != bool(short), \
                    f"last MB {kinds[-1]} at budget {spec.budget}, {wanted[-1]} without a budget"
                outcome = await self.link_frame(spec, f"{width}x{height} budget {spec.budget} ({kinds})")
                assert sum(decision.bits for decision in outcome.result.decisions) <= spec.budget - 135
                await self.check_events()


@pyuvm.test()
class WriteErrors(LinkTest):
    """SLVERR responses to reference writes raise EVENT.AXI_ERR once each and change nothing else."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.backpressure("random", seed=11)
        width, height = 48, 32
        columns, rows = 3, 2
        scene = LinkScene(width, height, self.np_rng, pan=(1, 1))
        layout = layout_for(columns, rows, self.rng)
        for number in range(3):
            target = 0 if self.written is None else 1 - self.written
            bursts = [address for address, _ in layout.bursts(target, columns, rows)]
            failing = self.rng.sample(bursts, 1 + 2 * number)
            self.store.fail_bursts(failing)
            before = self.store.ram.errors
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=1, layout=layout)
            self.build_records(spec)
            await self.link_frame(spec, f"frame {number} with {len(failing)} error responses")
            errors = self.store.ram.errors - before
            assert errors == len(failing), f"{errors} error responses sent, {len(failing)} planned"
            event = await self.check_events(extra={"AXI_ERR": errors})
            assert event & regs.event_mask("AXI_ERR"), "EVENT.AXI_ERR clear"
        self.store.fail_bursts(())


@pyuvm.test()
class LinkRecordErrors(LinkTest):
    """Short, overlong, skipped and surplus link records end their slices, and the next frame keeps off their rows."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.backpressure("random", seed=12)
        width, height = 64, 48
        scene = LinkScene(width, height, self.np_rng, pan=(1, -1))
        for number in range(3):
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=2)
            self.build_records(spec)
            good = spec.records
            if number == 1:
                # 5 cut in its prediction, 6 overlong, 8 skipped, and one record after the last MB
                damaged = good[:5] + [records.short(good[5], 30), records.overlong(good[6], 2), good[7]]
                damaged += good[9:] + [records.record_at(good[3], 1, 0)]
                spec.records = damaged
            outcome = await self.link_frame(spec, f"frame {number}")
            result = outcome.result
            shapes = [(item.kind, item.coded) for item in result.slices]
            kinds = [decision.type_name for decision in result.decisions]
            if number == 1:
                # the short record ends slice 0 after MB 4, 6 and 7 go without an event, 9 lies
                # ahead inside slice 1, so slice 1 is empty, and 10, 11 and the surplus record
                # come after the frame's last position
                assert shapes == [("ended", 5), ("empty", 0)], f"frame 1: slices {shapes}"
                assert kinds[5:] == ["drop"] * 7, f"frame 1: decisions {kinds}"
                for name in ("SHORT_REC", "ORDER", "EXTRA_REC"):
                    assert result.events[name], f"frame 1: the model saw no {name}"
                assert not result.events["LONG_REC"], "frame 1: LONG_REC from a discarded record"
                assert result.marked_rows, "frame 1: no rows marked invalid"
            else:
                assert "drop" not in kinds, f"frame {number}: decisions {kinds}"
            if number == 2:
                for decision in result.decisions:
                    assert decision.type_name not in ("skip", "inter"), \
                        f"frame 2: {decision.type_name} MB at ({decision.x}, {decision.y}) from invalid rows"
            await self.check_events()


@pyuvm.test()
class ResetMidLinkFrame(LinkTest):
    """A reset while reference writes are outstanding; the next link frame is intra and writes buffer 0."""

    watchdog_cycles = 1_000_000

    async def body(self):
        banks = link_banks(70, 70)
        scene = LinkScene(64, 48, self.np_rng, pan=(2, 0))
        for number, (bursts, pauses) in enumerate(((5, "stall"), (17, "bursty"), (0, "random"))):
            await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
            await self.program_qt(banks)
            self.backpressure(pauses, seed=20 + number)
            for index in range(2):
                spec = LinkSpec(64, 48, scene.frame(index), rows_per_slice=1)
                self.build_records(spec)
                await self.link_frame(spec, f"round {number} frame {index}")
                await self.check_events()

            # a third frame, cut by reset once the frame store has taken a number of bursts
            spec = LinkSpec(64, 48, scene.frame(2), rows_per_slice=1)
            self.build_records(spec)
            result = self.link_model.encode(self, spec)
            self.scoreboard.expect(result.packets, "frame cut by reset")
            target = 1 - self.written
            self.store.expect(spec.layout.bursts(target, 4, 3))
            taken = len(self.store.bursts)
            self.rec.send_beats(records.beat_stream(spec.records))
            while len(self.store.bursts) < taken + bursts:
                await ClockCycles(self.dut.clk, 1)
            await self.reset(cycles=3 + number)
            self.scoreboard.flush()
            self.store.flush()
            self.fresh_model()
            status = await self.status()
            assert status == regs.RESET_VALUE[regs.STATUS], f"round {number}: STATUS 0x{status:08x} after reset"

        await self.program_qt(banks)
        for index in range(2):
            spec = LinkSpec(64, 48, scene.frame(index), rows_per_slice=2)
            self.build_records(spec)
            await self.link_frame(spec, f"frame {index} after the last reset")
            await self.check_events()


@pyuvm.test()
class FrameDoneTiming(LinkTest):
    """FRAME_DONE after the later of the last beat and the last write response, timed on irq_o against a JPEG frame."""

    watchdog_cycles = 1_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.event_mask("FRAME_DONE"))
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.no_backpressure()
        # room for every response of a frame, so held responses never stop the writes
        self.store.ram.b_channel.queue_occupancy_limit = 8
        self.ends = []
        self.raises = []
        watcher = cocotb.start_soon(self.watch())

        jpeg = FrameSpec(32, 16, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        await self.run_frame(jpeg, label="JPEG frame")
        offset = self.raises[-1] - self.ends[-1]
        self.logger.info(f"JPEG frame: irq_o rises {offset} edges after the last beat")
        await self.check_events()

        orders = set()
        wrong = []
        # responses held until some cycles after the last beat, or released at once with the output slowed
        cases = [(32, 16, None), (16, 16, 30), (32, 16, 0), (32, 16, None), (16, 32, 1), (16, 16, 2), (32, 16, 3)]
        for number, (width, height, delay) in enumerate(cases):
            stall_responses = delay is not None
            scene = LinkScene(width, height, self.np_rng, pan=(1, 0))
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=1)
            self.build_records(spec)
            if stall_responses:
                self.store.ram.b_channel.pause = True
                release = cocotb.start_soon(self.release_responses(spec, delay))
            else:
                self.bs.set_backpressure("toggle", seed=number)
            raised = len(self.raises)
            outcome = await self.link_frame(spec, f"frame {number}")
            if stall_responses:
                release.cancel()
            self.bs.set_backpressure("none")
            last_beat = self.ends[-1]
            last_response = self.store.responses[-1]
            assert len(self.raises) == raised + 1, f"frame {number}: irq_o rose {len(self.raises) - raised} times"
            later = "response" if last_response > last_beat else "packet"
            orders.add(later)
            seen = self.raises[-1] - max(last_beat, last_response)
            self.logger.info(f"frame {number}: last beat at edge {last_beat}, last response at edge {last_response}, "
                             f"irq_o at edge {self.raises[-1]}")
            if seen != offset:
                wrong.append(f"frame {number}: irq_o rises {seen} edges after the last {later} (beat at edge "
                             f"{last_beat}, response at edge {last_response}), {offset} after a JPEG frame's last beat")
            assert outcome.result.events["FRAME_DONE"] == 1
            await self.check_events()
        watcher.cancel()
        assert not wrong, "; ".join(wrong)
        assert orders == {"response", "packet"}, f"only the {orders} came last"

    async def release_responses(self, spec, delay):
        """Hold B until delay cycles after the frame's last beat, so the last response comes after it."""
        wanted = len(self.ends) + 1 + len(spec.slices())
        while len(self.ends) < wanted:
            await RisingEdge(self.dut.clk)
        if delay:
            await ClockCycles(self.dut.clk, delay)
        self.store.ram.b_channel.pause = False

    async def watch(self):
        dut = self.dut
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            if dut.bs_tvalid.value == 1 and dut.bs_tready.value == 1 and dut.bs_tlast.value == 1:
                self.ends.append(cycles_now())
            irq = int(dut.irq.value)
            if irq and not previous:
                self.raises.append(cycles_now())
            previous = irq


def far_layout(columns, rows, rng):
    """Both buffers with address bit 39 set, the stride with bit 28 set and the chroma offset with bit 31 set."""
    stride = (1 << 28) + LUMA_TILE * (columns + rng.randrange(0, 4))
    chroma = max(rows * stride, 1 << 31) + CHROMA_TILE * rng.randrange(1, 8)
    bases = ((0xF8 << 32) + (rng.randrange(0, 1 << 12) << 12), (0x80 << 32) + (rng.randrange(0, 1 << 12) << 12))
    layout = RefLayout(tuple(base >> 8 for base in bases), stride, chroma)
    assert layout.fits(columns, rows) and chroma < 1 << 32
    return layout


def header_only(record):
    return records.short(record, len(record.beats) - 1)


def tied_types(decision):
    """Allowed candidate types whose cost equals that of the chosen type."""
    cost = decision.costs[decision.mb_type]
    return sorted(kind for kind in decision.allowed if decision.costs[kind] == cost)


@pyuvm.test()
class HeaderOnlyRecords(RecordErrorTest):
    """Records cut on their header beat at the last MB of a slice and of the frame, as the start-of-frame record,
    inside a slice that has already ended, and after the frame's last position."""

    watchdog_cycles = 2_000_000

    async def body(self):
        await self.prepare("random", 100)
        # 3 columns, 4 rows: with one row per slice, slices 0-2, 3-5, 6-8, 9-11
        await self.damaged("header only at the last MB of slice 0 and of the frame, then after the frame",
                           lambda good: good[:2] + [header_only(good[2])] + good[3:11] +
                           [header_only(good[11]), header_only(good[4])],
                           expected=[("ended", 2), ("whole", 3), ("whole", 3), ("ended", 2)])
        self.backpressure("bursty", seed=101)
        await self.damaged("header only at the start of the frame and at the last MB of slice 1, two rows per slice",
                           lambda good: [header_only(good[0])] + good[1:11] + [header_only(good[11])],
                           rows_per_slice=2, expected=[("empty", 0), ("ended", 5)])
        self.backpressure("stall", seed=102)
        await self.damaged("header only through the whole of slice 1 and at the last MB of slice 2",
                           lambda good: good[:3] + [header_only(good[3]), header_only(good[4]), header_only(good[5])] +
                           good[6:8] + [header_only(good[8])] + good[9:],
                           expected=[("whole", 3), ("empty", 0), ("ended", 2), ("whole", 3)])


@pyuvm.test()
class VectorExtremes(LinkTest):
    """Vector differences of plus and minus 510 in categories 7 to 9, vectors at and one past VRANGE, vectors of
    16 bits, and candidates of equal cost, with both reference buffers at the top of the address space."""

    watchdog_cycles = 2_000_000

    LONG = [
        [(255, 5), (-255, 100), (100, -200), (-20, 60)],
        [(-200, 255), (70, -255), (-150, 128), (0, -64)],
        [(-255, 10), (255, -10), (-32768, 32767), (256, -256)],
    ]
    BOUNDARY = [
        [(200, 0), (-201, 3), (0, 130), (5, -131)],
        [(-200, -130), (201, 131), (-200, 130), (0, -130)],
        [(199, 129), (200, 131), (-201, -130), (200, -130)],
    ]

    def moved_spec(self, spec, field, vrange, lambda_):
        columns, rows = spec.grid()
        vectors = {(x, y): field[y][x] for y in range(rows) for x in range(columns)}
        source = moved_source(self.reference_for(spec), vectors, self.np_rng, noise=0)
        moved = LinkSpec(spec.width, spec.height, source, vrange=vrange, lambda_=lambda_, vectors=vectors,
                         layout=spec.layout)
        self.build_records(moved)
        return moved

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt(link_banks(70, 70))
        self.backpressure("random", seed=140)
        width, height = 64, 48
        columns, rows = mb_grid(width, height)
        layout = far_layout(columns, rows, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
        spec = LinkSpec(width, height, scene.frame(0), vrange=(255, 255), lambda_=64, layout=layout)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()

        spec = self.moved_spec(spec, self.LONG, (255, 255), 64)
        outcome = await self.link_frame(spec, "long vectors")
        categories = set()
        differences = set()
        for decision in outcome.result.decisions:
            if decision.mb_type == link.MB_INTER:
                categories.update(extra_bits(int(value))[0] for value in decision.mvd)
                differences.update(int(value) for value in decision.mvd)
            if max(abs(value) for value in decision.mv) > 255:
                assert link.MB_INTER not in decision.costs, f"MB ({decision.x}, {decision.y}) vector {decision.mv}"
        assert {7, 8, 9} <= categories, f"vector difference categories {sorted(categories)}"
        assert {510, -510} <= differences, "no vector difference of plus and minus 510"
        await self.check_events()

        # at the range the vector is allowed, one past it not, where a wider range would choose inter
        self.backpressure("bursty", seed=141)
        spec = self.moved_spec(spec, self.BOUNDARY, (200, 130), 64)
        wide = dataclasses.replace(spec, vrange=(255, 255))
        free = copy.deepcopy(self.encoder).encode_frame(wide.desc(), copy.deepcopy(self.qt), wide.records)
        outcome = await self.link_frame(spec, "vectors at and past VRANGE (200, 130)")
        chosen = caught = 0
        for decision, unlimited in zip(outcome.result.decisions, free.decisions):
            inside = abs(decision.mv[0]) <= 200 and abs(decision.mv[1]) <= 130
            assert (link.MB_INTER in decision.costs) == inside, \
                f"MB ({decision.x}, {decision.y}) vector {decision.mv}: inter candidate {not inside}"
            chosen += int(inside and decision.mb_type == link.MB_INTER)
            caught += int(not inside and unlimited.mb_type == link.MB_INTER)
        assert chosen >= 4 and caught >= 2, f"{chosen} inter MBs at the range, {caught} past it would be inter"
        await self.check_events()

        # a still frame at LAMBDA 0: skip and inter both reconstruct the source exactly
        self.backpressure("random", seed=142)
        spec = self.moved_spec(spec, [[(0, 0)] * columns] * rows, (255, 255), 0)
        outcome = await self.link_frame(spec, "still frame at LAMBDA 0")
        for decision in outcome.result.decisions:
            ties = tied_types(decision)
            assert ties[:2] == [link.MB_SKIP, link.MB_INTER] and decision.mb_type == link.MB_SKIP, \
                f"MB ({decision.x}, {decision.y}) {decision.type_name} with costs {decision.costs}"
        await self.check_events()

        # a smaller frame is intra, where flat MBs at 128 cost 0 as intra and as fallback
        width, height = 48, 32
        planes = LinkScene(width, height, self.np_rng).frame(0)
        for name, size in (("Y", 16), ("Cb", 8), ("Cr", 8)):
            planes[name][:size, :] = 128
            planes[name][size:, :size] = 128
        spec = LinkSpec(width, height, planes, lambda_=0, layout=far_layout(3, 2, self.rng))
        self.build_records(spec)
        outcome = await self.link_frame(spec, "intra frame with flat MBs at LAMBDA 0")
        assert outcome.result.intra_frame
        for decision in outcome.result.decisions[:4]:
            assert tied_types(decision) == [link.MB_INTRA, link.MB_FALLBACK] and decision.modes == (0, 0, 0, 0), \
                f"MB ({decision.x}, {decision.y}) {decision.type_name} modes {decision.modes} costs {decision.costs}"
        await self.check_events()


@pyuvm.test()
class SetsFromJpegFrames(LinkTest):
    """Sets installed by JPEG frames between link frames.

    The next link header carries the code lengths of such a set with the next identifier, and the frame-start
    check of a link frame on an adapted set takes the larger F of that set and the default set.
    """

    watchdog_cycles = 2_000_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.backpressure("bursty", seed=130)
        width, height = 48, 32
        layout = layout_for(3, 2, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(1, 0), fresh=1)
        numbers = iter(range(16))

        async def link_frame(adapt, label, budget=0xFFFFFFFF):
            spec = LinkSpec(width, height, scene.frame(next(numbers)), adapt=adapt, budget=budget, layout=layout)
            self.build_records(spec)
            outcome = await self.link_frame(spec, label)
            result = outcome.result
            if not result.rejected:
                header = self.bs.packets[outcome.first].data
                assert (header[139], header[140]) == (result.set_id, int(result.lengths_carried)), \
                    f"{label}: header set {header[139]} carrying {header[140]}, model set {result.set_id} " \
                    f"carrying {int(result.lengths_carried)}"
            await self.check_events()
            return result

        async def jpeg_frame(adapt, label):
            spec = FrameSpec(width, height, 1, rows_per_slice=1, adapt=adapt, content="random", rng=self.np_rng,
                             qtables=banks[0])
            await self.run_frame(spec, label=label)
            await self.check_events()

        result = await link_frame(0, "first link frame")
        assert (result.set_id, result.lengths_carried) == (0, True)
        await jpeg_frame(1, "JPEG frame that is counted")
        await jpeg_frame(1, "JPEG frame that installs set 1")
        result = await link_frame(0, "link frame on set 1")
        assert (result.set_id, result.lengths_carried) == (1, True)

        current = link_fallback_bound(self.encoder.current)
        default = link_fallback_bound(huffman.DEFAULT_SET)
        assert current != default, f"F {current} of set 1 equals that of the default set"
        limit = link_admission_limit(width, height, 1, max(current, default))
        result = await link_frame(0, f"budget {limit - 1}, one below the limit", budget=limit - 1)
        assert result.rejected, "the model accepts a budget below the limit"
        result = await link_frame(0, f"budget {limit} at the limit", budget=limit)
        assert (result.rejected, result.set_id, result.lengths_carried) == (False, 1, False)

        result = await link_frame(1, "link frame that installs set 2")
        assert (result.set_id, result.lengths_carried) == (2, True)
        await jpeg_frame(1, "JPEG frame that installs set 3")
        await jpeg_frame(0, "JPEG frame without adaptation")
        result = await link_frame(0, "link frame on set 3")
        assert (result.set_id, result.lengths_carried) == (3, True)


@pyuvm.test()
class RejectionsKeepState(LinkErrorTest):
    """Invalid rows survive link frames rejected for every reason and a JPEG frame.

    The next accepted frame is a predicted frame that keeps off the rows, and a WIDTH change inside the same
    MB columns makes an intra frame. The reference buffers lie at the top of the address space.
    """

    watchdog_cycles = 2_000_000

    async def body(self):
        await self.start(quality=70, pauses="random", seed=110)
        width, height = 48, 64
        layout = far_layout(3, 4, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(1, 0), fresh=0)
        spec = LinkSpec(width, height, scene.frame(0), layout=layout)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()

        # an error response in row 1, and a short record that ends the slice of row 3
        self.backpressure("bursty", seed=111)
        spec = self.still_spec(width, height, layout=layout, write_errors={(1, 1, "luma"): RESP_SLVERR})
        spec.records = spec.records[:10] + [records.short(spec.records[10], 30)] + spec.records[11:]
        outcome = await self.link_frame(spec, "frame that marks rows 1 and 3")
        assert outcome.lost_rows == [1] and outcome.result.marked_rows == [3], \
            f"rows {outcome.lost_rows} lost and {outcome.result.marked_rows} marked"
        await self.check_events(extra={"AXI_ERR": 1})

        self.backpressure("random", seed=112)
        limit = link_admission_limit(width, height, 1, link_fallback_bound(huffman.DEFAULT_SET))
        low_entry = copy.deepcopy(self.banks)
        low_entry[0][1][40] = 1
        source = self.still_spec(width, height, layout=layout)
        cases = [
            ("WIDTH 0", dict(width=0), None),
            ("HEIGHT 0", dict(height=0), None),
            ("WIDTH 4097", dict(width=4097), None),
            ("HEIGHT 2177", dict(height=2177), None),
            ("SLICE.ROWS 0", dict(rows_per_slice=0), None),
            ("4:2:2", dict(chroma=2), None),
            ("budget one below the limit", dict(budget=limit - 1), None),
            ("an entry of 1 in table 1", {}, low_entry),
        ]
        for label, fields, banks in cases:
            if banks is not None:
                await self.program_qt(banks)
            spec = dataclasses.replace(source, **fields)
            outcome = await self.link_frame(spec, f"rejected for {label}")
            assert outcome.result.rejected, f"{label}: the model accepts the frame"
            await self.check_events()
            if banks is not None:
                await self.program_qt(self.banks)

        jpeg = FrameSpec(40, 24, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=self.banks[0])
        await self.run_frame(jpeg, label="JPEG frame after the rejections")
        await self.check_events()

        await self.respects(width, height, [1, 3], "first accepted frame after the rejections", layout=layout)
        await self.check_events()

        spec = self.still_spec(40, height, layout=layout)
        outcome = await self.link_frame(spec, "WIDTH 40 after 48, both 3 MB columns")
        assert outcome.result.intra_frame, "the model codes a predicted frame after a change of WIDTH"
        await self.check_events()


@pyuvm.test()
class RefreshBandMaps(LinkTest):
    """Refresh bands of one, two and more columns, with W = 0 between them, and the left map of every header.

    Every frame is compared packet by packet with the model, so each header's left map and each intra MB's
    left availability in the band must match the refresh records of the model.
    """

    watchdog_cycles = 2_000_000

    # REFRESH.COLUMNS of each frame after the first, which is intra
    WIDTHS = [2, 2, 2, 2, 0, 1, 1, 3, 8, 2, 2]

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = link_banks(75, 40)
        await self.program_qt(banks)
        self.backpressure("random", seed=21)
        width, height = 112, 32
        columns, mb_rows = -(-width // 16), -(-height // 16)
        scene = LinkScene(width, height, self.np_rng, pan=(2, 1), fresh=1)
        layout = layout_for(columns, mb_rows, self.rng)
        closed = 0
        for index, refresh in enumerate([2] + self.WIDTHS):
            spec = LinkSpec(width, height, scene.frame(index), rows_per_slice=1, refresh=refresh, layout=layout)
            self.build_records(spec)
            label = f"frame {index} REFRESH.COLUMNS {refresh} {spec.label()}"
            self.logger.info(label)
            outcome = await self.link_frame(spec, label)
            await self.check_events()
            result = outcome.result
            assert not result.rejected, f"{label}: rejected"
            left_open = result.left_open
            assert not left_open[0], f"{label}: the model opens column 0"
            if result.intra_frame or refresh == 0:
                assert all(left_open[1:]), f"{label}: a closed column in a frame without a band: {left_open}"
            closed += int(not all(left_open[1:]))
            self.logger.info(f"{label}: left map {[int(flag) for flag in left_open]}")
        assert closed >= 4, f"only {closed} frames had a column without its left samples"
