"""Frames through jv_venc against the model, libjpeg-turbo, ffmpeg and a double-precision DCT."""

import numpy as np
import pyuvm

from venc_env import (
    ANNEX_K_CHROMA,
    ANNEX_K_LUMA,
    FrameSpec,
    VencTest,
    block_positions,
    compare_coefficients,
    regs,
    scaled_table,
)
from jv_model import dct, decoder, libjpeg
from jv_model.records import beats_to_blocks, block_is_chroma

BOUNDARY_MARGIN = 1.0 / 64


def random_banks(rng):
    qualities = [rng.choice([10, 35, 50, 75, 90, 97]) for _ in range(4)]
    return [[scaled_table(ANNEX_K_LUMA, qualities[0]), scaled_table(ANNEX_K_CHROMA, qualities[1])],
            [scaled_table(ANNEX_K_LUMA, qualities[2]), scaled_table(ANNEX_K_CHROMA, qualities[3])]]


class FrameTest(VencTest):
    """Checks shared by the frame tests."""

    def check_decoders(self, spec, result, jpeg, label):
        expected = result.coefficients()
        compare_coefficients(f"{label} libjpeg-turbo", libjpeg.read_coefficients(jpeg, self.build_dir), expected)
        compare_coefficients(f"{label} model decoder", decoder.decode_coefficients(jpeg), expected)

    def check_double_dct(self, spec, result, jpeg, label):
        """Coded blocks decoded from the output equal the rounded double-precision quotients."""
        decoded = decoder.decode_coefficients(jpeg)
        checked = skipped = 0
        chroma_flags = block_is_chroma(spec.chroma)
        columns, _ = spec.mcu_grid()
        for index, record in enumerate(spec.records):
            if result.mcu_kinds[index] != "coded":
                continue
            blocks = beats_to_blocks(record.beats[1:], spec.chroma)
            positions = block_positions(spec.chroma, index % columns, index // columns)
            for block, is_chroma, (component, row, column) in zip(blocks, chroma_flags, positions):
                table = result.qtables[int(is_chroma)]
                rounded, distance = dct.quantize_double(dct.fdct_double(block), table)
                seen = np.asarray(decoded[component][row][column]).reshape(8, 8)
                sure = distance > BOUNDARY_MARGIN
                wrong = np.argwhere(sure & (seen != rounded))
                assert not len(wrong), (
                    f"{label} MCU {index} block {component}/{row}/{column} coefficient {tuple(wrong[0])}: "
                    f"{seen[tuple(wrong[0])]}, double-precision {rounded[tuple(wrong[0])]}")
                checked += int(sure.sum())
                skipped += int((~sure).sum())
        assert checked, f"{label}: no coefficient checked against the double-precision DCT"
        return checked, skipped


@pyuvm.test()
class RandomFrames(FrameTest):
    """Every chroma format at one MCU, odd sizes and several slice heights, with backpressure on both sides."""

    watchdog_cycles = 900_000

    CASES = [
        (0, 8, 8, 1), (1, 16, 16, 1), (2, 16, 8, 1), (3, 8, 8, 1),
        (0, 37, 21, 2), (1, 50, 34, 1), (2, 45, 19, 2), (3, 23, 29, 3),
        (1, 64, 64, 3), (0, 24, 40, 10), (2, 48, 16, 1), (3, 17, 9, 2),
    ]

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        checked = skipped = 0
        for number, (chroma, width, height, rows) in enumerate(self.CASES):
            banks = random_banks(self.rng)
            await self.program_qt(banks)
            qbank = self.rng.getrandbits(1)
            content = self.rng.choice(["random", "smooth", "checker", "smooth", "max"])
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, qbank=qbank, content=content,
                             rng=self.np_rng, qtables=banks[qbank])
            self.rec.set_gaps(self.rng.choice(["none", "random", "bursty"]), seed=number)
            self.bs.set_backpressure(self.rng.choice(["none", "random", "bursty", "toggle"]), seed=number)
            label = f"frame {number} {spec.label()} {content}"
            self.logger.info(label)
            result, first = await self.run_frame(spec, label=label)
            jpeg = b"".join(data for _, data in self.packets_of(first, len(result.packets)))
            self.check_decoders(spec, result, jpeg, label)
            more, fewer = self.check_double_dct(spec, result, jpeg, label)
            checked += more
            skipped += fewer
            await self.check_events()
        self.logger.info(f"{checked} coefficients equal the double-precision DCT, {skipped} near a boundary")
        assert self.scoreboard.matched >= sum(1 for _ in self.CASES) * 2


@pyuvm.test()
class MotionJpeg(FrameTest):
    """Multi-frame sequences with adaptation off and on; ffmpeg and libjpeg-turbo read them."""

    watchdog_cycles = 1_500_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[scaled_table(ANNEX_K_LUMA, 75), scaled_table(ANNEX_K_CHROMA, 75)],
                 [scaled_table(ANNEX_K_LUMA, 40), scaled_table(ANNEX_K_CHROMA, 40)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        longest_build = 0
        for adapt, chroma, width, height in ((0, 1, 48, 32), (1, 2, 40, 24), (1, 1, 64, 48)):
            frames = []
            for number in range(4):
                content = ["smooth", "random", "checker", "smooth"][number]
                spec = FrameSpec(width, height, chroma, rows_per_slice=2, adapt=adapt, qbank=number & 1,
                                 content=content, rng=self.np_rng, qtables=banks[number & 1])
                label = f"sequence adapt={adapt} frame {number} {spec.label()} {content}"
                self.logger.info(label)
                result, first = await self.run_frame(spec, label=label)
                jpeg = b"".join(data for _, data in self.packets_of(first, len(result.packets)))
                self.check_decoders(spec, result, jpeg, label)
                frames.append(jpeg)
                status = await self.status()
                assert regs.status_fields(status)["cur_set"] == self.encoder.cur_set, \
                    f"{label}: STATUS.CUR_SET {regs.status_fields(status)['cur_set']}, model {self.encoder.cur_set}"
                assert regs.status_fields(status)["set_pending"] == self.encoder.set_pending, \
                    f"{label}: STATUS.SET_PENDING differs from the model"
                if adapt:
                    build = await self.read_reg(regs.BUILD_CYCLES)
                    assert 0 < build < 40_000, f"{label}: BUILD_CYCLES {build}"
                    longest_build = max(longest_build, build)
                await self.check_events()
            ok, errors = libjpeg.ffmpeg_decode_ok(frames, self.build_dir)
            assert ok, f"ffmpeg rejects the adapt={adapt} sequence: {errors}"
        self.metric("build_cycles_longest", longest_build, "cycles", 40_000, "<")


@pyuvm.test()
class BackToBack(FrameTest):
    """DR-2: frames switching chroma format and size with records presented without gaps."""

    watchdog_cycles = 600_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [scaled_table(ANNEX_K_LUMA, 90), scaled_table(ANNEX_K_CHROMA, 90)]]
        await self.program_qt(banks)
        layouts = [(1, 48, 32, 1), (0, 40, 16, 2), (3, 24, 24, 1), (2, 32, 24, 3), (1, 16, 16, 1),
                   (3, 40, 8, 1), (0, 16, 24, 1), (2, 64, 8, 1)]
        specs = [FrameSpec(w, h, c, rows_per_slice=r, qbank=i & 1, content="random", rng=self.np_rng,
                           qtables=banks[i & 1]) for i, (c, w, h, r) in enumerate(layouts)]
        self.rec.set_gaps("none")
        self.bs.set_backpressure("random")
        results, _ = await self.run_stream(specs)
        errors = regs.event_mask("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC", "REJECT")
        event = await self.check_events()
        assert not event & errors, f"error events {regs.event_names(event & errors)}"
        assert self.scoreboard.matched == sum(len(result.packets) for result in results)


@pyuvm.test()
class Wide4096(FrameTest):
    """DR-5: 4096-wide frames in every chroma format at one or two MCU rows."""

    watchdog_cycles = 3_000_000

    async def body(self):
        banks = [[scaled_table(ANNEX_K_LUMA, 50), scaled_table(ANNEX_K_CHROMA, 50)],
                 [scaled_table(ANNEX_K_LUMA, 50), scaled_table(ANNEX_K_CHROMA, 50)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("none")
        frames = []
        for chroma, height, rows in ((0, 16, 2), (1, 16, 1), (2, 8, 1), (3, 8, 1)):
            spec = FrameSpec(4096, height, chroma, rows_per_slice=rows, content="smooth", rng=self.np_rng,
                             qtables=banks[0])
            result, first = await self.run_frame(spec)
            jpeg = b"".join(data for _, data in self.packets_of(first, len(result.packets)))
            self.check_decoders(spec, result, jpeg, spec.label())
            ok, errors = libjpeg.ffmpeg_decode_ok([jpeg], self.build_dir)
            assert ok, f"ffmpeg rejects {spec.label()}: {errors}"
            frames.append(jpeg)
            await self.check_events()
        ok, errors = libjpeg.ffmpeg_decode_ok(frames, self.build_dir)
        assert ok, f"ffmpeg rejects the 4096-wide sequence: {errors}"


def straddles(packet):
    """Offsets of a stuffed 0xFF in the last byte of an output word followed by a restart marker."""
    return [offset for offset in range(7, len(packet) - 3, 8)
            if packet[offset] == 0xFF and packet[offset + 1] == 0x00
            and packet[offset + 2] == 0xFF and 0xD0 <= packet[offset + 3] <= 0xD7]


@pyuvm.test()
class StuffedStraddle(FrameTest):
    """A stuffed 0xFF ends an output word and its 0x00 starts the next, just before RSTn."""

    watchdog_cycles = 300_000

    async def body(self):
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [scaled_table(ANNEX_K_LUMA, 95), scaled_table(ANNEX_K_CHROMA, 95)]]
        await self.program_qt(banks)
        found = None
        for attempt in range(400):
            chroma = attempt % 4
            width = 8 * (1 + attempt % 7) + 8 * (attempt // 28)
            qbank = (attempt // 4) & 1
            content = ("stuffing", "random", "max")[attempt % 3]
            spec = FrameSpec(width, 32, chroma, rows_per_slice=2, qbank=qbank, content=content,
                             rng=self.np_rng, qtables=banks[qbank])
            trial = self.dry_run(spec)
            if any(straddles(data) for tuser, data in trial.packets[1:]):
                found = spec
                break
        assert found is not None, "no frame with a stuffed byte straddling a word before RSTn was found"
        self.logger.info(f"straddle found with {found.label()} {found.content} after {attempt + 1} trials")
        self.bs.set_backpressure("toggle")
        result, first = await self.run_frame(found)
        seen = [offset for packet in self.packets_of(first, len(result.packets))[1:] for offset in straddles(packet[1])]
        assert seen, "the output has no stuffed 0xFF straddling a word before a restart marker"
        self.logger.info(f"straddling stuffed bytes at packet offsets {seen}")
        await self.check_events()
