"""Slice latency (DR-1) and throughput measurements."""

import pyuvm

from venc_agents import cycles_now
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, VencTest, regs, scaled_table

LATENCY_LIMIT = 1200


@pyuvm.test()
class SliceLatency(VencTest):
    """Cycles from acceptance of a slice's last record's final beat to the slice's TLAST."""

    watchdog_cycles = 900_000

    async def body(self):
        banks = [[scaled_table(ANNEX_K_LUMA, 98), scaled_table(ANNEX_K_CHROMA, 98)],
                 [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        self.bs.set_backpressure("none")
        self.rec.set_gaps("none")
        worst = (0, "")
        cases = [
            # all-nonzero MCUs behind a full pipeline
            (1, 64, 32, 1, "max", 0), (1, 48, 32, 2, "max", 0), (3, 32, 16, 1, "max", 0),
            (2, 48, 16, 1, "max", 0), (0, 64, 16, 1, "max", 0),
            # slices of one or two MCUs
            (1, 16, 48, 1, "max", 0), (1, 32, 32, 1, "max", 0), (0, 8, 24, 1, "random", 0),
            (3, 16, 16, 1, "max", 0), (2, 16, 24, 1, "max", 0),
            # slices right after an adaptive frame's table build
            (2, 16, 24, 1, "max", 1), (1, 32, 32, 1, "max", 1), (1, 16, 32, 1, "max", 1),
        ]
        for chroma, width, height, rows, content, adapt in cases:
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, adapt=adapt, content=content,
                             rng=self.np_rng, qtables=banks[0])
            before = len(self.rec.accepted_last)
            result, first = await self.run_frame(spec)
            accepted = self.rec.accepted_last[before:]
            assert len(accepted) == len(spec.records), "record acceptance count differs"
            end = 0
            frame_worst = 0
            for index, count in enumerate(spec.slices()):
                end += count
                packet = self.bs.packets[first + 1 + index]
                latency = packet.last_cycle - accepted[end - 1]
                label = f"{spec.label()} {content} slice {index} ({count} MCUs)"
                if latency > worst[0]:
                    worst = (latency, label)
                frame_worst = max(frame_worst, latency)
                assert latency <= LATENCY_LIMIT, f"{label}: TLAST {latency} cycles after the last record"
            self.logger.info(f"{spec.label()} {content} adapt={adapt}: worst slice latency {frame_worst} cycles")
            await self.check_events()
        self.logger.info(f"worst slice latency {worst[0]} cycles: {worst[1]}")
        self.metric("slice_latency_worst", worst[0], "cycles", LATENCY_LIMIT, "<=")


@pyuvm.test()
class Throughput(VencTest):
    """Cycles per MCU of a 4:2:0 frame without backpressure, header packet cycles, table build cycles."""

    watchdog_cycles = 900_000

    async def body(self):
        banks = [[scaled_table(ANNEX_K_LUMA, 75), scaled_table(ANNEX_K_CHROMA, 75)],
                 [scaled_table(ANNEX_K_LUMA, 75), scaled_table(ANNEX_K_CHROMA, 75)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("none")
        self.rec.set_gaps("none")
        for adapt, content in ((0, "smooth"), (0, "max"), (1, "random"), (1, "max")):
            spec = FrameSpec(256, 64, 1, rows_per_slice=2, adapt=adapt, content=content, rng=self.np_rng,
                             qtables=banks[0])
            sent = cycles_now()
            result, first = await self.run_frame(spec)
            packets = self.bs.packets[first:first + len(result.packets)]
            mcus = len(spec.records)
            per_mcu = (packets[-1].last_cycle - sent) / mcus
            header = packets[0].last_cycle - packets[0].first_cycle + 1
            self.metric(f"cycles_per_mcu_420_{content}_adapt{adapt}", round(per_mcu, 1), "cycles")
            self.metric(f"header_packet_cycles_{content}_adapt{adapt}", header, "cycles")
            assert packets[0].beats == -(-len(result.packets[0][1]) // 8)
            assert header >= packets[0].beats
            if adapt:
                build = await self.read_reg(regs.BUILD_CYCLES)
                self.metric(f"build_cycles_{content}_adapt{adapt}", build, "cycles", 40_000, "<")
                assert 0 < build < 40_000, f"BUILD_CYCLES {build}"
            await self.check_events()
