"""Record errors, frames cut short and table parity errors."""

import os

import cocotb
import pyuvm

from venc_env import FrameSpec, VencTest, annex_k_banks, compare_coefficients, regs
from jv_model import decoder, libjpeg
from jv_model.records import drop_tlast, overlong, record_at, short


class ErrorTest(VencTest):
    def check_stream(self, result, first, label):
        packets = self.packets_of(first, len(result.packets))
        jpeg = b"".join(data for _, data in packets)
        assert jpeg.endswith(b"\xff\xd9"), f"{label}: the stream does not end with EOI"
        if result.aborted:
            # the scan of an aborted frame ends early: its markers must parse, and libjpeg-turbo may only
            # complain about the missing data
            segments = decoder.Parser(jpeg).parse()
            self.logger.info(f"{label}: {len(segments)} restart intervals up to EOI")
            try:
                libjpeg.read_coefficients(jpeg, self.build_dir)
            except ValueError as error:
                assert "premature end of data segment" in str(error), f"{label}: {error}"
                self.logger.info(f"{label}: libjpeg-turbo reports {error}")
            return segments
        expected = result.coefficients()
        compare_coefficients(f"{label} libjpeg-turbo", libjpeg.read_coefficients(jpeg, self.build_dir), expected)
        compare_coefficients(f"{label} model decoder", decoder.decode_coefficients(jpeg), expected)
        return jpeg


@pyuvm.test()
class RecordErrors(ErrorTest):
    """Short, overlong, out-of-order, missing-TLAST and extra records; the stream still parses."""

    watchdog_cycles = 700_000

    async def body(self):
        banks = annex_k_banks(80)
        await self.start_jpeg(banks)
        self.rec.set_gaps("random")

        for chroma in (1, 0, 2, 3):
            spec = FrameSpec(64, 48, chroma, rows_per_slice=2, content="random", rng=self.np_rng,
                             qtables=banks[0])
            good = spec.records
            columns, rows = spec.mcu_grid()
            damaged = [good[0], good[1], short(good[2], 3), good[3], overlong(good[4], 2), good[5]]
            # position 6 skipped, then an older address, then one outside the frame
            damaged += [good[7], record_at(good[5], 1, 1), record_at(good[8], columns + 1, 0), good[8]]
            # no TLAST on 9, so 10 runs into it
            damaged += [drop_tlast(good[9]), good[10], good[11]]
            damaged += good[12:]
            # beyond the last MCU
            damaged += [record_at(good[3], 2, rows - 1), record_at(good[4], 0, 0)]
            spec.records = damaged
            label = f"record errors {spec.label()}"
            self.logger.info(label)
            result, first = await self.run_frame(spec, label=label)
            self.check_stream(result, first, label)
            for name in ("SHORT_REC", "LONG_REC", "ORDER", "EXTRA_REC"):
                assert result.events[name], f"{label}: the model saw no {name}, the stimulus is wrong"
            event = await self.check_events()
            assert int(self.dut.irq.value) == 0
            self.logger.info(f"{label}: events {regs.event_names(event)}")

        clean = FrameSpec(32, 32, 1, rows_per_slice=1, rng=self.np_rng, qtables=banks[1], qbank=1)
        result, first = await self.run_frame(clean, label="clean frame after errors")
        self.check_stream(result, first, "clean frame after errors")
        event = await self.check_events()
        assert not event & regs.event_mask("SHORT_REC", "LONG_REC", "ORDER", "EXTRA_REC")


@pyuvm.test()
class CutShort(ErrorTest):
    """DR-8: frames cut mid-row and mid-slice by the next start-of-frame record."""

    watchdog_cycles = 700_000

    async def body(self):
        banks = annex_k_banks()
        await self.start_jpeg(banks)
        specs = []
        # mid-row in the second slice, mid-slice at a row boundary, mid-row in the first slice, one record only
        for chroma, width, height, rows, keep in ((2, 48, 32, 2, 7), (3, 24, 32, 2, 9), (1, 64, 48, 3, 2),
                                                 (0, 40, 16, 1, 1)):
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, content="random", rng=self.np_rng,
                             qtables=banks[0])
            spec.records = spec.records[:keep]
            specs.append(spec)
        specs.append(FrameSpec(32, 16, 1, rows_per_slice=1, rng=self.np_rng, qtables=banks[0]))
        results, firsts = await self.run_stream(specs)
        for spec, result, first in zip(specs[:-1], results, firsts):
            assert result.events["CUT_SHORT"] == 1, f"{spec.label()}: the model did not cut the frame"
            self.check_stream(result, first, f"cut short {spec.label()}")
        self.check_stream(results[-1], firsts[-1], "frame after the cut frames")
        await self.check_events()


def find_code_table(top):
    """mem_q arrays of the code table RAM under jv_huff, found by name."""
    pattern = os.environ.get("JV_CODE_TABLE", "u_code")
    found = []

    def walk(handle, path, depth):
        if depth > 8:
            return
        for child in handle:
            name = child._name
            if name == "mem_q":
                found.append((path, child))
            elif hasattr(child, "__iter__") and not name.endswith(("_q", "_d", "_i", "_o")):
                try:
                    walk(child, f"{path}.{name}", depth + 1)
                except TypeError:
                    pass

    walk(top.u_venc.u_huff, "u_venc.u_huff", 0)
    for path, _ in found:
        cocotb.log.info(f"mem_q under jv_huff: {path}")
    chosen = [(path, handle) for path, handle in found if pattern in path]
    assert chosen, f"no code table mem_q matching '{pattern}' among {[path for path, _ in found]}"
    return chosen


@pyuvm.test()
class ParityError(ErrorTest):
    """DR-11: a flipped code table bit after an adaptive set is installed ends the frame with EOI."""

    watchdog_cycles = 700_000

    async def body(self):
        banks = annex_k_banks()
        await self.start_jpeg(banks)

        # two adaptive frames: the second runs on a built set and leaves another pending
        for number in range(2):
            spec = FrameSpec(48, 32, 1, rows_per_slice=1, adapt=1, content="smooth", rng=self.np_rng,
                             qtables=banks[0])
            result, first = await self.run_frame(spec, label=f"adaptive frame {number}")
            await self.check_events()
        assert self.encoder.set_pending, "the model has no pending set to corrupt"

        # corrupt every entry of the half that the next frame installs, so its first look-up fails
        half = self.encoder.pending.name[-1]
        spec = FrameSpec(48, 32, 1, rows_per_slice=1, adapt=1, content="random", rng=self.np_rng,
                         qtables=banks[0])
        trial = self.dry_run(spec)
        first_dc = int(trial.quantized[0][0][0])
        target = (0, abs(first_dc).bit_length())
        flipped = 0
        for path, memory in find_code_table(self.dut):
            if f"[{half}]" not in path:
                continue
            for index in range(len(memory)):
                word = memory[index].value
                memory[index].value = int(word) ^ 1
                flipped += 1
        assert flipped, f"no code table words of half {half} found"
        self.logger.info(f"flipped bit 0 of {flipped} words of code table half {half}, "
                         f"first look-up is table 0 symbol {target[1]}")
        result, first = await self.run_frame(spec, label="frame with a parity error", parity_fail=target)
        assert result.aborted and result.events["PARITY"] == 1
        self.check_stream(result, first, "frame with a parity error")
        event = await self.check_events()
        assert event & regs.event_mask("PARITY")
        status = regs.status_fields(await self.status())
        assert status["cur_set"] == self.encoder.cur_set

        # the next frame uses the default set
        spec = FrameSpec(48, 32, 1, rows_per_slice=2, adapt=1, content="random", rng=self.np_rng,
                         qtables=banks[0])
        result, first = await self.run_frame(spec, label="frame after the parity error")
        assert result.table_set.name == "default"
        self.check_stream(result, first, "frame after the parity error")
        assert regs.status_fields(await self.status())["cur_set"] == self.encoder.cur_set
        await self.check_events()
