"""Long run outside CI: a 1920x1080 link frame pair and its cycles per MB (DR-12)."""

import pyuvm

from venc_env import regs
from venc_link import CYCLES_PER_MB_TARGET, LinkScene, LinkSpec, LinkTest, layout_for, link_banks, mb_grid


@pyuvm.test()
class FullFrameLinkPair(LinkTest):
    """An intra and a predicted 1920x1080 frame in four-row slices with adaptation, checked like every link frame."""

    watchdog_cycles = 40_000_000

    async def body(self):
        banks = link_banks(70, 70)
        await self.program_qt(banks)
        self.no_backpressure()
        width, height = 1920, 1080
        columns, rows = mb_grid(width, height)
        scene = LinkScene(width, height, self.np_rng, pan=(3, -2), fresh=40)
        layout = layout_for(columns, rows, self.rng)
        misses = []
        for number in range(2):
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=4, adapt=1, lambda_=400,
                            layout=layout)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"1080p frame {number}")
            kind = "intra" if outcome.result.intra_frame else "predicted"
            assert outcome.result.intra_frame == (number == 0), f"1080p frame {number} is {kind}"
            cycles = outcome.end - outcome.start
            build = await self.read_reg(regs.BUILD_CYCLES)
            assert build > 0, f"1080p frame {number}: BUILD_CYCLES is 0 after an adaptive frame"
            average = (cycles + build) / (columns * rows)
            self.logger.info(f"1080p frame {number} {kind}: {cycles} cycles and {build} build cycles")
            self.metric(f"link_cycles_per_mb_1080p_{kind}", round(average, 1), "cycles", CYCLES_PER_MB_TARGET, "<=")
            if average > CYCLES_PER_MB_TARGET:
                misses.append(f"{kind} frame {average:.1f} cycles per MB ({cycles} frame cycles plus {build} build "
                              f"cycles over {columns * rows} MBs)")
            await self.check_events()
        self.logger.info(f"decisions: {self.coverage.summary()}")
        assert not misses, f"{'; '.join(misses)}, limit {CYCLES_PER_MB_TARGET}"
