"""Long run outside CI: a full 4096x2176 frame (DR-5)."""

import os

import pyuvm

from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, VencTest, compare_coefficients, \
    regs, scaled_table
from jv_model import libjpeg

CHROMA = int(os.environ.get("JV_LONG_CHROMA", "1"))


@pyuvm.test()
class FullFrame4096(VencTest):
    """One 4096x2176 frame in eight-row slices, checked against the model, libjpeg-turbo and ffmpeg."""

    watchdog_cycles = 60_000_000

    async def body(self):
        banks = [[scaled_table(ANNEX_K_LUMA, 60), scaled_table(ANNEX_K_CHROMA, 60)],
                 [scaled_table(ANNEX_K_LUMA, 60), scaled_table(ANNEX_K_CHROMA, 60)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("none")
        spec = FrameSpec(4096, 2176, CHROMA, rows_per_slice=8, content="smooth", rng=self.np_rng,
                         qtables=banks[0])
        result, first = await self.run_frame(spec)
        jpeg = b"".join(data for _, data in self.packets_of(first, len(result.packets)))
        compare_coefficients("libjpeg-turbo", libjpeg.read_coefficients(jpeg, self.build_dir),
                             result.coefficients())
        ok, errors = libjpeg.ffmpeg_decode_ok([jpeg], self.build_dir)
        assert ok, f"ffmpeg rejects the full frame: {errors}"
        cycles = self.bs.packets[-1].last_cycle - self.bs.packets[first].first_cycle
        self.metric("full_frame_cycles_per_mcu", round(cycles / len(spec.records), 1), "cycles")
        await self.check_events()
        assert await self.read_reg(regs.FRAME_NUM) == result.frame_num
