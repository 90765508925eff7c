"""Long run outside CI: drop and refresh on 1920x1080 link frames."""

import pyuvm

from test_venc_recovery import DropAndRefresh


@pyuvm.test()
class DropAndRefresh1080(DropAndRefresh):
    """Random slice drops without reports on 1920x1080 frames in four-row slices, then frames until the receiver
    matches the encoder's reconstruction, against ceil(120 / W) + 1 for a W that divides the 120 columns and one
    that does not."""

    watchdog_cycles = 600_000_000
    drop_frames = 2

    async def body(self):
        await self.start(quality=70, pauses="none", seed=400)
        self.no_backpressure()
        for refresh in (16, 24):
            await self.converge(1920, 1080, refresh, f"1080p W {refresh}", rows_per_slice=4)
