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
        worst = 0
        for number in range(2):
            spec = LinkSpec(width, height, scene.frame(number), rows_per_slice=4, adapt=1, lambda_=400,
                            layout=layout)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"1080p frame {number}")
            build = await self.read_reg(regs.BUILD_CYCLES)
            per_mb = (outcome.end - outcome.start + build) / (columns * rows)
            kind = "intra" if number == 0 else "predicted"
            self.metric(f"link_cycles_per_mb_1080p_{kind}", round(per_mb, 1), "cycles", CYCLES_PER_MB_TARGET, "<=")
            worst = max(worst, per_mb)
            await self.check_events()
        self.logger.info(f"decisions: {self.coverage.summary()}")
        assert worst <= CYCLES_PER_MB_TARGET, f"{worst:.1f} cycles per MB, target {CYCLES_PER_MB_TARGET}"
