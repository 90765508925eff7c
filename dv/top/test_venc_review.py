"""Cases from the second review of the plan: parity errors inside a frame, rows per slice, rejected frames."""

import copy

import pyuvm
from cocotb.triggers import ClockCycles

from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, annex_k_banks, regs, scaled_table
from test_venc_budget import BudgetTest, admission_limit
from test_venc_errors import ErrorTest
from jv_model import huffman
from jv_model.records import record_at, short

# code table layout: table bases, and the fields of one word
TABLE_BASE = {
    huffman.TABLE_DC_LUMA: 0,
    huffman.TABLE_AC_LUMA: 12,
    huffman.TABLE_DC_CHROMA: 174,
    huffman.TABLE_AC_CHROMA: 186,
    huffman.TABLE_SIDE: 348,
}
PARITY_BIT = 21
CODE_LSB = 5
CODE_MASK = 0xFFFF
LENGTH_MASK = 0x1F

EOI = b"\xff\xd9"


def entry_index(table, symbol):
    """Word of a symbol in the code table RAM."""
    if table in (huffman.TABLE_AC_LUMA, huffman.TABLE_AC_CHROMA):
        if symbol == huffman.EOB:
            offset = 0
        elif symbol == huffman.ZRL:
            offset = 1
        else:
            offset = (symbol >> 4) * 10 + (symbol & 0xF) + 1
    else:
        offset = symbol
    return TABLE_BASE[table] + offset


def slice_of(tuser):
    return (tuser >> 20) & 0x1FF


def frame_of(tuser):
    return (tuser >> 4) & 0xFFFF


class ReviewTest(ErrorTest):
    """Code table backdoor and the checks of a frame ended by a parity error."""

    def code_word(self, half, index):
        return self.dut.u_venc.u_huff.u_code.g_half[half].u_ram.mem_q[index]

    async def corrupt_entry(self, table_set, table, symbol):
        """Flip the stored parity of one entry of a built set, after checking the word against the model."""
        half = int(table_set.name[-1])
        index = entry_index(table, symbol)
        handle = self.code_word(half, index)
        word = int(handle.value)
        code, length = table_set[table].lookup(symbol)
        assert length, f"table {table} symbol {symbol:#x} has no code in {table_set.name}"
        stored = ((word >> CODE_LSB) & CODE_MASK, word & LENGTH_MASK)
        assert stored == (code, length), (
            f"code table half {half} word {index} holds code {stored[0]:#x} length {stored[1]}, the model's "
            f"{table_set.name} has {code:#x} length {length} for table {table} symbol {symbol:#x}")
        parity = bin(word & ((1 << PARITY_BIT) - 1)).count("1") & 1
        assert word >> PARITY_BIT & 1 == parity, f"word {index} of half {half} has odd parity before the fault"
        handle.value = word ^ (1 << PARITY_BIT)
        await ClockCycles(self.dut.clk, 2)
        assert int(self.code_word(half, index).value) == word ^ (1 << PARITY_BIT), "the backdoor write did not stick"
        self.logger.info(f"flipped the parity of half {half} word {index} (table {table} symbol {symbol:#x})")
        return half, index, word

    async def check_status_set(self, label):
        status = regs.status_fields(await self.status())
        assert status["cur_set"] == self.encoder.cur_set, \
            f"{label}: STATUS.CUR_SET {status['cur_set']}, model {self.encoder.cur_set}"
        assert status["set_pending"] == self.encoder.set_pending, \
            f"{label}: STATUS.SET_PENDING {status['set_pending']}, model {self.encoder.set_pending}"

    def check_aborted(self, spec, result, first, label):
        """Slices before the failing one as the model has them, then the failing one ending in EOI."""
        assert result.aborted and result.events["PARITY"] == 1, f"{label}: the model did not abort"
        seen = self.packets_of(first, len(self.bs.packets) - first)
        assert len(seen) == len(result.packets), f"{label}: {len(seen)} packets, model {len(result.packets)}"
        columns, _ = spec.mcu_grid()
        failing = result.abort_position // (columns * spec.rows_per_slice)
        for (tuser, data), (model_tuser, model_data) in zip(seen[:-1], result.packets[:-1]):
            assert (tuser, data) == (model_tuser, model_data), \
                f"{label}: packet slice {slice_of(model_tuser)} before the failing slice differs from the model"
        tuser, data = seen[-1]
        assert tuser == result.packets[-1][0] and slice_of(tuser) == failing, \
            f"{label}: last packet TUSER 0x{tuser:08x}, the failing slice is {failing}"
        assert data.endswith(EOI), f"{label}: the failing slice does not end with EOI"
        assert data == result.packets[-1][1], f"{label}: the failing slice differs from the model"
        self.check_stream(result, first, label)


class ParityMidFrame(ReviewTest):
    """A parity error on one AC luma entry whose first use lies well inside a multi-slice frame."""

    watchdog_cycles = 600_000
    chroma = 1
    width = 80
    height = 64
    rows_per_slice = 1

    def first_uses(self, spec, table):
        """First MCU position at which each symbol of a table is packed, from a dry run of the model."""
        trial = copy.deepcopy(self.encoder)
        first = {}
        position = [0]
        pack = trial.pack

        def logging_pack(packer, symbols, parity_fail):
            for symbol in symbols:
                if symbol.table == table:
                    first.setdefault(symbol.value, position[0])
            position[0] += 1
            return pack(packer, symbols, parity_fail)

        trial.pack = logging_pack
        trial.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records)
        return first

    def pick_symbol(self, spec):
        columns, _ = spec.mcu_grid()
        per_slice = columns * spec.rows_per_slice
        slices = len(spec.slices())
        first = self.first_uses(spec, huffman.TABLE_AC_LUMA)
        late = {symbol: position for symbol, position in first.items() if position >= 6 and position >= per_slice}
        assert late, f"{spec.label()}: no AC luma symbol is first used at MCU 6 or later outside slice 0"
        inner = {symbol: position for symbol, position in late.items()
                 if position // per_slice < slices - 1 and position % columns}
        choices = sorted(inner or late)
        symbol = self.rng.choice(choices)
        return symbol, first[symbol]

    async def body(self):
        banks = annex_k_banks(75)
        await self.start_jpeg(banks)
        self.rec.set_gaps("random")

        def frame(adapt, qbank=0):
            return FrameSpec(self.width, self.height, self.chroma, rows_per_slice=self.rows_per_slice, adapt=adapt,
                             qbank=qbank, content="random", rng=self.np_rng, qtables=banks[qbank])

        for number in range(2):
            spec = frame(1)
            result, first = await self.run_frame(spec, label=f"training frame {number}")
            self.check_stream(result, first, f"training frame {number}")
            await self.check_events()
        assert self.encoder.set_pending, "the model has no pending set after two adaptive frames"

        spec = frame(1)
        pending = self.encoder.pending
        symbol, position = self.pick_symbol(spec)
        columns, _ = spec.mcu_grid()
        trial = self.dry_run(spec, parity_fail=(huffman.TABLE_AC_LUMA, symbol))
        assert trial.aborted and trial.abort_position == position, \
            f"dry run aborts at {trial.abort_position}, first use of {symbol:#x} is at {position}"
        self.logger.info(f"{spec.label()}: table 1 symbol {symbol:#x} is first used at MCU {position} "
                         f"(slice {position // (columns * spec.rows_per_slice)} of {len(spec.slices())})")
        await self.corrupt_entry(pending, huffman.TABLE_AC_LUMA, symbol)

        label = "frame with a parity error"
        result, first = await self.run_frame(spec, label=label, parity_fail=(huffman.TABLE_AC_LUMA, symbol))
        assert result.table_set.name == pending.name
        self.check_aborted(spec, result, first, label)
        event = await self.check_events()
        assert event & regs.event_mask("PARITY"), "EVENT.PARITY clear after the parity error"
        assert not event & regs.event_mask("FRAME_DONE"), "FRAME_DONE raised for an aborted frame"
        await self.check_status_set(label)

        # the next frame runs on the default set, the one after on a set built after the error
        for number in range(2):
            label = f"frame {number + 1} after the parity error"
            spec = frame(1, qbank=number)
            result, first = await self.run_frame(spec, label=label)
            assert (result.table_set.name == "default") == (number == 0), \
                f"{label}: the model codes with {result.table_set.name}"
            assert not result.aborted
            self.check_stream(result, first, label)
            event = await self.check_events()
            assert not event & regs.event_mask("PARITY"), f"{label}: EVENT.PARITY set"
            await self.check_status_set(label)
        assert await self.read_reg(regs.FRAME_NUM) == result.frame_num


@pyuvm.test()
class ParityMidFrame420(ParityMidFrame):
    """4:2:0, 5 x 4 MCUs, one row per slice."""


@pyuvm.test()
class ParityMidFrameGray(ParityMidFrame):
    """Grayscale, 4 x 6 MCUs, two rows per slice."""

    chroma = 0
    width = 32
    height = 48
    rows_per_slice = 2


@pyuvm.test()
class ParityAdaptOff(ReviewTest):
    """A trained set stays current with ADAPT off; a parity error in it returns every later frame to the default set."""

    watchdog_cycles = 600_000

    async def body(self):
        banks = annex_k_banks(60)
        await self.start_jpeg(banks)

        for number in range(2):
            spec = FrameSpec(32, 32, 3, rows_per_slice=2, adapt=1, content="random", rng=self.np_rng,
                             qtables=banks[0])
            result, first = await self.run_frame(spec, label=f"training frame {number}")
            self.check_stream(result, first, f"training frame {number}")
            await self.check_events()
        current = self.encoder.current
        assert current.name != "default", "the model has no trained set after two adaptive frames"

        # ADAPT off keeps the trained set current, and its chroma EOB is hit in the first MCU
        target = (huffman.TABLE_AC_CHROMA, huffman.EOB)
        spec = FrameSpec(32, 32, 3, rows_per_slice=2, adapt=0, content="random", rng=self.np_rng, qtables=banks[0])
        trial = self.dry_run(spec, parity_fail=target)
        assert trial.table_set.name == current.name and trial.aborted, "the model does not use the trained set"
        half, index, word = await self.corrupt_entry(current, *target)
        label = "ADAPT off, parity error in the current set"
        result, first = await self.run_frame(spec, label=label, parity_fail=target)
        self.check_aborted(spec, result, first, label)
        event = await self.check_events()
        assert event & regs.event_mask("PARITY"), "EVENT.PARITY clear after the parity error"
        await self.check_status_set(label)

        for number, (chroma, width, height, qbank) in enumerate(((3, 32, 32, 0), (1, 48, 32, 1))):
            label = f"ADAPT off, frame {number + 1} after the parity error"
            spec = FrameSpec(width, height, chroma, rows_per_slice=1, adapt=0, qbank=qbank, content="random",
                             rng=self.np_rng, qtables=banks[qbank])
            result, first = await self.run_frame(spec, label=label)
            assert result.table_set.name == "default" and not result.aborted, f"{label}: model state"
            self.check_stream(result, first, label)
            event = await self.check_events()
            assert not event & regs.event_mask("PARITY"), f"{label}: EVENT.PARITY set"
            assert event & regs.event_mask("FRAME_DONE"), f"{label}: no FRAME_DONE"
            await self.check_status_set(label)

        still = int(self.code_word(half, index).value)
        if still != word ^ (1 << PARITY_BIT):
            self.logger.warning(f"half {half} word {index} no longer holds the fault: 0x{still:06x}")


@pyuvm.test()
class BudgetManyRows(BudgetTest):
    """One slice over every row of a tall frame: the guard reserves the end of every row, at and above the limit."""

    watchdog_cycles = 1_000_000

    CASES = [
        (0, 64, 256, 32, "random", 0),
        (0, 64, 256, 32, "stuffing", 1),
        (1, 32, 512, 40, "random", 1),
        (1, 32, 512, 40, "stuffing", 0),
    ]

    async def body(self):
        banks = annex_k_banks(90)
        await self.start_jpeg(banks)
        fallbacks = coded = 0
        rejected_formats = set()
        for chroma, width, height, rows, content, qbank in self.CASES:
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, qbank=qbank, content=content,
                             rng=self.np_rng, qtables=banks[qbank])
            assert len(spec.slices()) == 1 and spec.mcu_grid()[1] == 32
            limit = self.limit_of(spec)
            free = max(8 * len(data) for _, data in self.dry_run(spec).packets[1:])
            assert free > limit, f"{spec.label()} {content}: unconstrained size {free} is below the limit {limit}"
            budgets = [limit, limit + self.rng.randint(1, 400), (limit + free) // 2, free]
            if chroma not in rejected_formats:
                budgets.insert(0, limit - 1)
                rejected_formats.add(chroma)
            for budget in budgets:
                spec.budget = budget
                label = f"{spec.label()} {content} bank {qbank} budget {budget} (limit {limit})"
                before = len(self.bs.packets)
                result, packets = await self.budget_frame(spec, label)
                if budget < limit:
                    assert result.rejected and len(self.bs.packets) == before, f"{label}: not rejected"
                    continue
                assert not result.rejected and len(packets) == 2, f"{label}: expected one slice packet"
                used = 8 * len(packets[1][1])
                self.logger.info(f"{label}: {used} bits, {budget - used} spare, "
                                 f"{result.events['FALLBACK']} fallbacks")
                fallbacks += result.events["FALLBACK"]
                coded += result.mcu_kinds.count("coded")
        assert fallbacks and coded, "the budgets forced no fallback or coded no MCU"


@pyuvm.test()
class BudgetShortLastSlice(BudgetTest):
    """A last slice one row shorter than the others runs its guard with its own row count, at a tight budget."""

    watchdog_cycles = 1_000_000

    CASES = [
        (0, 32, 120, 8, "random"),
        (1, 32, 240, 8, "random"),
        (3, 24, 56, 4, "max"),
    ]

    async def body(self):
        banks = annex_k_banks()
        await self.start_jpeg(banks)
        tight_last = 0
        for chroma, width, height, rows, content in self.CASES:
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, content=content, rng=self.np_rng,
                             qtables=banks[0])
            columns, mcu_rows = spec.mcu_grid()
            last_rows = mcu_rows - rows * (len(spec.slices()) - 1)
            assert len(spec.slices()) >= 2 and last_rows == rows - 1, f"{spec.label()}: last slice is not short"
            limit = self.limit_of(spec)
            for budget in (limit, limit + 31, limit + 2 * 31 * rows):
                spec.budget = budget
                label = f"{spec.label()} {content} budget {budget} (limit {limit})"
                result, packets = await self.budget_frame(spec, label)
                assert not result.rejected, f"{label}: rejected"
                last_kinds = result.mcu_kinds[-last_rows * columns:]
                if "fallback" in last_kinds and "coded" in last_kinds:
                    tight_last += 1
                self.logger.info(f"{label}: last slice {last_kinds.count('fallback')} fallbacks of "
                                 f"{len(last_kinds)}, {8 * len(packets[-1][1])} bits")
        assert tight_last >= 3, f"only {tight_last} frames had a last slice with both coded and fallback MCUs"


@pyuvm.test()
class RejectedFrameKeepsState(ReviewTest):
    """A frame rejected for its budget emits nothing; the set it installs and the frame numbers follow the model."""

    watchdog_cycles = 600_000

    async def body(self):
        banks = annex_k_banks(80)
        await self.start_jpeg(banks)

        def frame(adapt, content="random", budget=0xFFFFFFFF, chroma=1, width=32, height=16):
            return FrameSpec(width, height, chroma, rows_per_slice=1, budget=budget, adapt=adapt, content=content,
                             rng=self.np_rng, qtables=banks[0])

        async def coded(spec, label):
            result, first = await self.run_frame(spec, label=label)
            assert not result.rejected, f"{label}: rejected by the model"
            self.check_stream(result, first, label)
            assert [frame_of(tuser) for tuser, _ in self.packets_of(first, len(result.packets))] == \
                [result.frame_num] * len(result.packets)
            await self.check_events()
            await self.check_status_set(label)
            assert await self.read_reg(regs.FRAME_NUM) == result.frame_num
            return result

        async def rejected(spec, label):
            before = len(self.bs.packets)
            result, _ = await self.run_frame(spec, label=label)
            assert result.rejected, f"{label}: the model admits the frame"
            await ClockCycles(self.dut.clk, 500)
            assert len(self.bs.packets) == before, f"{label}: a rejected frame emitted packets"
            event = await self.check_events()
            assert event & regs.event_mask("REJECT"), f"{label}: EVENT.REJECT clear"
            await self.check_status_set(label)
            assert await self.read_reg(regs.FRAME_NUM) == result.frame_num
            return result

        # content without EOB gives the built set a longer fallback than the default set
        await coded(frame(1, content="max", width=48, height=32), "adaptive frame 0")
        assert self.encoder.set_pending

        # admitted with the default set's bound alone, rejected with the installed set's
        spec = frame(1)
        trial = self.dry_run(spec)
        assert trial.fb_current > trial.fb_default, \
            f"the built set's bound {trial.fb_current} is not above the default's {trial.fb_default}"
        spec.budget = admission_limit(spec, trial.fb_default)
        assert spec.budget < admission_limit(spec, trial.fb_bound)
        await rejected(spec, f"ADAPT frame rejected at budget {spec.budget}")
        assert self.encoder.cur_set != regs.CUR_SET_DEFAULT and not self.encoder.set_pending

        # with ADAPT off the next frame shows which set the rejected frame left current
        result = await coded(frame(0), "ADAPT off after the rejected frame")
        assert result.table_set.name != "default"

        # a rejected frame with ADAPT off leaves a pending set pending
        await coded(frame(1, chroma=2), "adaptive frame building a set")
        assert self.encoder.set_pending
        await rejected(frame(0, budget=64), "ADAPT off frame rejected with a set pending")
        assert self.encoder.set_pending
        result = await coded(frame(1, chroma=0), "adaptive frame installing the pending set")
        assert result.table_set.name != "default"


@pyuvm.test()
class SliceLatencyShortLast(ReviewTest):
    """DR-1 with the last record of every slice cut short: its TLAST beat is held by the slice-end gate."""

    watchdog_cycles = 900_000

    async def body(self):
        banks = [[scaled_table(ANNEX_K_LUMA, 98), scaled_table(ANNEX_K_CHROMA, 98)],
                 [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        self.bs.set_backpressure("none")
        self.rec.set_gaps("none")
        worst = (0, "")
        for chroma, width, height, rows, drop in ((1, 64, 32, 1, 23), (1, 48, 32, 2, 12), (3, 32, 16, 1, 11),
                                                   (1, 64, 32, 1, 1), (2, 48, 16, 1, 16)):
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, content="max", rng=self.np_rng,
                             qtables=banks[0])
            records = list(spec.records)
            end = 0
            for count in spec.slices():
                end += count
                records[end - 1] = short(records[end - 1], drop)
            spec.records = records
            before = len(self.rec.accepted_last)
            result, first = await self.run_frame(spec, label=f"short last records {spec.label()}")
            self.check_stream(result, first, f"short last records {spec.label()}")
            assert result.events["SHORT_REC"] == len(spec.slices())
            accepted = self.rec.accepted_last[before:]
            end = 0
            for index, count in enumerate(spec.slices()):
                end += count
                packet = self.bs.packets[first + 1 + index]
                latency = packet.last_cycle - accepted[end - 1]
                if latency > worst[0]:
                    worst = (latency, f"{spec.label()} drop {drop} slice {index}")
        self.logger.info(f"short last record: worst slice latency {worst[0]} cycles, {worst[1]}")
        assert worst[0] <= 1200, f"slice TLAST {worst[0]} cycles after its last record, {worst[1]}"


@pyuvm.test()
class CutShortThenSofAhead(ReviewTest):
    """A frame cut short by a start-of-frame record whose address lies ahead of MCU (0, 0)."""

    watchdog_cycles = 700_000

    async def body(self):
        banks = annex_k_banks()
        await self.start_jpeg(banks)
        cut = FrameSpec(48, 32, 1, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        cut.records = cut.records[:4]
        ahead = FrameSpec(32, 32, 3, rows_per_slice=2, content="random", rng=self.np_rng, qtables=banks[0])
        ahead.records = [record_at(ahead.records[1], 1, 0, sof=True)] + ahead.records[2:]
        clean = FrameSpec(16, 16, 0, rows_per_slice=1, content="random", rng=self.np_rng, qtables=banks[0])
        specs = [cut, ahead, clean]
        results, firsts = await self.run_stream(specs)
        assert results[0].events["CUT_SHORT"] == 1, "the model did not cut the first frame"
        assert results[1].events["ORDER"] == 1, "the model saw no ORDER for the start-of-frame record"
        for spec, result, first in zip(specs, results, firsts):
            self.check_stream(result, first, f"cut then ahead {spec.label()}")
        event = await self.check_events()
        assert event & regs.event_mask("CUT_SHORT", "ORDER")

