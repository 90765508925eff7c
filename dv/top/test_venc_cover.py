"""Default-table sweeps, adapted DC tables, aborts in a record, full queues in both modes, SLICE_BYTES_MAX meetings."""

import copy
from collections import Counter

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from scipy.fft import idctn

from venc_agents import cycles_now
from venc_env import ANNEX_K_CHROMA, ANNEX_K_LUMA, FrameSpec, regs, scaled_table
from venc_link import LinkSpec, LinkTest, noise_planes
from test_venc_budget import admission_limit
from test_venc_corner import apb_transfer, at_edge
from test_venc_review import ReviewTest, slice_of
from jv_model import dct, huffman
from jv_model.records import beat_stream, block_layout, mcu_geometry, mcu_grid, short

# sweep quantizer: DC and one wide AC position at 1, every other AC entry at 4
WIDE_POSITION = 39
NARROW_STEP = 4
WIDE_SIZES = (7, 8, 9, 10)
NARROW_SIZES = (1, 2, 3, 4, 5, 6)
SAMPLE_SWING = 118
SIZE_MARGIN = 40

# DC values in coding order of each component: every category from 1 to 11 as a step up or down
DC_WALK = [1, 0, 3, 0, 6, 0, 12, 0, 24, 0, 48, 0, 96, 0, 192, 0, 384, 0, 767, 0, -520, 520, 0]
TRAINING_SWING = 127

DC_TABLES = (huffman.TABLE_DC_LUMA, huffman.TABLE_DC_CHROMA)
TABLE_NAMES = {0: "luma DC", 1: "luma AC", 2: "chroma DC", 3: "chroma AC"}


def basis_peaks():
    """Largest sample magnitude of each DCT basis function of unit weight, natural order."""
    peaks = []
    for k in range(64):
        impulse = np.zeros(64)
        impulse[k] = 1.0
        peaks.append(float(np.abs(idctn(impulse.reshape(8, 8), norm="ortho")).max()))
    return peaks


PEAKS = basis_peaks()


def sweep_table():
    table = [NARROW_STEP] * 64
    table[0] = 1
    table[dct.ZIGZAG[WIDE_POSITION]] = 1
    return table


def magnitude(size, step):
    """DCT magnitude whose quotient by step has the given bit length, clear of both ends of its range."""
    low = ((1 << (size - 1)) - 0.5) * step
    high = ((1 << size) - 0.5) * step
    return low + min((high - low) / 2, SIZE_MARGIN)


def swing_of(position, size, table):
    k = dct.ZIGZAG[position]
    return magnitude(size, table[k]) * PEAKS[k]


def run_field(gap):
    """Run of the run/size symbol that follows the ZRL symbols of a gap of zeros."""
    while gap > 15:
        gap -= 16
    return gap


def synthesise_block(plan, dc, table, rng, attempts=200):
    """Samples whose model quantization has q(0) = dc and, in zigzag order, exactly the planned sizes."""
    coefficients = np.zeros(64)
    coefficients[0] = dc * table[0]
    for position, size in plan.items():
        k = dct.ZIGZAG[position]
        coefficients[k] = rng.choice((-1, 1)) * magnitude(size, table[k])
    ideal = idctn(coefficients.reshape(8, 8), norm="ortho") + 128.0
    for attempt in range(attempts):
        jitter = rng.uniform(-0.45, 0.45, (8, 8)) if attempt else 0.0
        block = np.clip(np.rint(ideal + jitter), 0, 255).astype(np.int64)

        # the DC path is exact, so the block sum is set to eight times the wanted DC
        excess = int(block.sum()) - 64 * 128 - 8 * dc * table[0]
        for cell in rng.permutation(64):
            if excess == 0:
                break
            y, x = divmod(int(cell), 8)
            step = -1 if excess > 0 else 1
            if 0 <= block[y, x] + step <= 255:
                block[y, x] += step
                excess += step

        quantized = dct.quantize_blocks(dct.fdct_int_blocks(block), table).reshape(64)
        scan = [int(quantized[k]) for k in dct.ZIGZAG]
        sizes = {position: abs(scan[position]).bit_length() for position in range(1, 64) if scan[position]}
        if scan[0] == dc and sizes == plan:
            return block.astype(np.uint8)
    raise AssertionError(f"no samples quantize to DC {dc} and zigzag sizes {plan}")


def plan_block(room, table, wide_needed, narrow_needed):
    """Zigzag sizes {position: size} of one block that use up needed run/size pairs within a sample swing."""
    plan = {}

    def fill(first, last, current, budget):
        while True:
            best = None
            for run, size in narrow_needed:
                position = current + run + 1
                if position < first or position > last or position == WIDE_POSITION:
                    continue
                cost = swing_of(position, size, table)
                if cost <= budget and (best is None or (run, size) > best[0]):
                    best = ((run, size), position, cost)
            if best is None:
                return current, budget
            pair, position, cost = best
            narrow_needed.remove(pair)
            plan[position] = pair[1]
            current = position
            budget -= cost

    # a wide size at WIDE_POSITION, with the nonzero before it placing its run
    wide = None
    for run, size in sorted(wide_needed, key=lambda pair: (-pair[1], pair[0])):
        if swing_of(WIDE_POSITION, size, table) + swing_of(WIDE_POSITION - run - 1, 1, table) <= room:
            wide = (run, size)
            break
    if wide is None:
        fill(1, 63, 0, room)
        return plan
    wide_needed.remove(wide)
    run, size = wide
    plan[WIDE_POSITION] = size
    before = WIDE_POSITION - run - 1
    budget = room - swing_of(WIDE_POSITION, size, table) - swing_of(before, 1, table)
    current, budget = fill(1, before - 1, 0, budget)
    budget += swing_of(before, 1, table)

    # the nonzero before the wide one takes a needed narrow size where its own run allows
    gap = run_field(before - current - 1)
    plan[before] = 1
    for candidate in sorted((size for other, size in narrow_needed if other == gap), reverse=True):
        if swing_of(before, candidate, table) <= budget:
            plan[before] = candidate
            narrow_needed.remove((gap, candidate))
            break
    budget -= swing_of(before, plan[before], table)
    fill(WIDE_POSITION + 1, 63, WIDE_POSITION, budget)
    return plan


def coding_order(width, height, chroma):
    """(plane, MCU row, top, left) of every block of a frame in coding order."""
    columns, rows = mcu_grid(width, height, chroma)
    mcu_w, mcu_h, _, _ = mcu_geometry(chroma)
    order = []
    for mcu_y in range(rows):
        for mcu_x in range(columns):
            for plane, top, left in block_layout(chroma):
                scale_y, scale_x = (mcu_h, mcu_w) if plane == "Y" else (8, 8)
                order.append((plane, mcu_y, mcu_y * scale_y + top, mcu_x * scale_x + left))
    return order


def empty_planes(width, height, chroma):
    columns, rows = mcu_grid(width, height, chroma)
    mcu_w, mcu_h, _, _ = mcu_geometry(chroma)
    planes = {"Y": np.zeros((rows * mcu_h, columns * mcu_w), dtype=np.uint8)}
    if chroma:
        planes["Cb"] = np.zeros((rows * 8, columns * 8), dtype=np.uint8)
        planes["Cr"] = np.zeros((rows * 8, columns * 8), dtype=np.uint8)
    return planes


def sweep_planes(width, height, chroma, table, rng):
    """Planes whose blocks between them code every run/size pair and DC category of luma and of chroma."""
    order = coding_order(width, height, chroma)
    planes = empty_planes(width, height, chroma)
    seen = Counter()
    dcs = []
    for plane, _, _, _ in order:
        dcs.append(DC_WALK[seen[plane]] if seen[plane] < len(DC_WALK) else 0)
        seen[plane] += 1

    plans = {}
    for group in (("Y",), ("Cb", "Cr")):
        wide = [(run, size) for size in WIDE_SIZES for run in range(16)]
        narrow = [(run, size) for size in NARROW_SIZES for run in range(16)]
        for index, (plane, _, _, _) in enumerate(order):
            if plane in group:
                room = SAMPLE_SWING - abs(dcs[index]) * table[0] / 8.0
                plans[index] = plan_block(room, table, wide, narrow)
        name = "luma" if group == ("Y",) else "chroma"
        assert not wide and not narrow, f"too few {name} blocks for {len(wide)} wide and {len(narrow)} narrow pairs"

    for index, (plane, _, top, left) in enumerate(order):
        planes[plane][top:top + 8, left:left + 8] = synthesise_block(plans[index], dcs[index], table, rng)
    return planes


def training_categories(count, rng):
    """DC categories of a training frame: 7 in half the blocks, 6, 5 and 4 in halving shares, 0 to 2 once."""
    plan = [0, 1, 2] + [4] * (count // 16) + [5] * (count // 8) + [6] * (count // 4)
    plan += [7] * (count - len(plan))
    return [int(category) for category in rng.permutation(plan)]


def training_planes(width, height, chroma, table, rng):
    """Blocks whose DC differences follow training_categories and whose only AC term is at zigzag 63."""
    order = coding_order(width, height, chroma)
    planes = empty_planes(width, height, chroma)
    categories = {}
    for group in (("Y",), ("Cb", "Cr")):
        members = [index for index, (plane, _, _, _) in enumerate(order) if plane in group]
        categories.update(zip(members, training_categories(len(members), rng)))

    # each row starts from zero like the DC predictors, so every difference has its planned category
    values = {}
    row = None
    for index, (plane, mcu_y, top, left) in enumerate(order):
        if mcu_y != row:
            row = mcu_y
            values = {"Y": 0, "Cb": 0, "Cr": 0}
        category = categories[index]
        step = 0 if category == 0 else int(rng.integers(1 << (category - 1), 1 << category))
        up, down = values[plane] + step, values[plane] - step
        values[plane] = up if up <= TRAINING_SWING and (down < -TRAINING_SWING or rng.random() < 0.5) else down
        planes[plane][top:top + 8, left:left + 8] = synthesise_block({63: 1}, values[plane], table, rng)
    return planes


def group_peaks(table):
    """Largest code length plus category in the DC category groups 0 to 3, 4 to 7 and 8 to 11."""
    return [max(table.length[category] + category for category in range(first, first + 4)) for first in (0, 4, 8)]


class CoverTest(ReviewTest):
    def symbol_trace(self, spec, **model_kwargs):
        """Symbols that the model packs for each MCU of a frame, without advancing the model."""
        trial = copy.deepcopy(self.encoder)
        trace = []
        pack = trial.pack

        def tracing_pack(packer, symbols, parity_fail):
            trace.append([(symbol.table, symbol.value) for symbol in symbols])
            return pack(packer, symbols, parity_fail)

        trial.pack = tracing_pack
        trial.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records, **model_kwargs)
        return trace

    def census(self, spec):
        counts = {table: Counter() for table in range(4)}
        for symbols in self.symbol_trace(spec):
            for table, value in symbols:
                counts[table][value] += 1
        return counts

    def first_uses(self, spec, table):
        """First MCU position at which each symbol of a table is packed."""
        first = {}
        for position, symbols in enumerate(self.symbol_trace(spec)):
            for other, value in symbols:
                if other == table:
                    first.setdefault(value, position)
        return first

    async def check_frame(self, spec, label, **model_kwargs):
        result, first = await self.run_frame(spec, label=label, **model_kwargs)
        if not result.rejected:
            self.check_stream(result, first, label)
        await self.check_events()
        await self.check_status_set(label)
        return result, first


@pyuvm.test()
class DefaultTableSweep(CoverTest):
    """With ADAPT clear, frames whose blocks code every symbol of the four default JPEG tables."""

    watchdog_cycles = 500_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        table = sweep_table()
        banks = [[table, table], [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        self.rec.set_gaps("random")
        for chroma, width, height, rows in ((3, 64, 80, 3), (1, 128, 64, 2)):
            planes = sweep_planes(width, height, chroma, table, self.np_rng)
            spec = FrameSpec(width, height, chroma, rows_per_slice=rows, planes=planes)
            label = f"default table sweep {spec.label()}"

            # the stimulus proves its own coverage on the model
            counts = self.census(spec)
            for table_id, alphabet in enumerate(huffman.ALPHABETS[:4]):
                missing = sorted(set(alphabet) - set(counts[table_id]))
                assert not missing, f"{label}: {TABLE_NAMES[table_id]} symbols never coded: " \
                    f"{[f'{symbol:#04x}' for symbol in missing]}"
            self.logger.info(f"{label}: every DC category and run/size symbol of both table pairs is coded, "
                             f"{sum(sum(counter.values()) for counter in counts.values())} symbols")

            result, _ = await self.check_frame(spec, label)
            assert result.table_set.name == "default", f"{label}: the model codes with {result.table_set.name}"
            assert set(result.mcu_kinds) == {"coded"}, f"{label}: MCU kinds {Counter(result.mcu_kinds)}"


@pyuvm.test()
class DcGroupsAdapted(CoverTest):
    """An adapted DC table with categories 0 to 3 rare and 4 to 7 common: FB_BOUND and the frame-start check."""

    watchdog_cycles = 600_000

    async def body(self):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        table = sweep_table()
        banks = [[table, table], [ANNEX_K_LUMA, ANNEX_K_CHROMA]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        chroma, width, height, rows = 3, 64, 64, 2

        def frame(adapt, costly=False):
            planes = training_planes(width, height, chroma, table, self.np_rng)
            if costly:
                # noise in every fourth MCU, which only the spare of the slice can pay for
                blocks = len(block_layout(chroma))
                for index, (plane, _, top, left) in enumerate(coding_order(width, height, chroma)):
                    if index // blocks % 4 == 3:
                        planes[plane][top:top + 8, left:left + 8] = self.np_rng.integers(0, 256, (8, 8))
            return FrameSpec(width, height, chroma, rows_per_slice=rows, adapt=adapt, planes=planes)

        # training frame on the default set
        spec = frame(1)
        counts = self.census(spec)
        for table_id in DC_TABLES:
            rare = sum(counts[table_id][category] for category in range(4))
            common = sum(counts[table_id][category] for category in range(4, 8))
            beyond = sum(counts[table_id][category] for category in range(8, 12))
            assert beyond == 0 and 0 < rare * 8 < common, \
                f"training frame {TABLE_NAMES[table_id]} categories 0-3: {rare}, 4-7: {common}, 8-11: {beyond}"
        await self.check_frame(spec, "training frame")
        built = self.encoder.pending
        assert built is not None, "the model built no set from the training frame"
        for table_id in DC_TABLES:
            peaks = group_peaks(built[table_id])
            lengths = [built[table_id].length[category] for category in range(12)]
            self.logger.info(f"built {TABLE_NAMES[table_id]} lengths {lengths}, group peaks {peaks}")
            assert peaks[0] > peaks[1], \
                f"built {TABLE_NAMES[table_id]}: group 0-3 peak {peaks[0]} does not exceed group 4-7 peak {peaks[1]}"

        # the built set becomes current at a budget exactly at the limit
        spec = frame(1, costly=True)
        trial = self.dry_run(spec)
        assert trial.table_set.name == built.name, f"the model codes with {trial.table_set.name}"
        assert trial.fb_current > trial.fb_default, \
            f"the built set's bound {trial.fb_current} is not above the default's {trial.fb_default}"
        limit = admission_limit(spec, trial.fb_bound)
        spec.budget = limit
        label = f"built set at the limit {limit}"
        result, first = await self.check_frame(spec, label)
        assert not result.rejected, f"{label}: rejected by the model"
        await self.check_slices(spec, result, first, label)

        # ADAPT clear keeps the built set current: one bit below the limit, then at it
        for budget in (limit - 1, limit):
            spec = frame(0, costly=True)
            spec.budget = budget
            label = f"ADAPT clear, budget {budget} against the limit {limit}"
            before = len(self.bs.packets)
            result, first = await self.check_frame(spec, label)
            assert result.table_set.name == built.name, f"{label}: the model codes with {result.table_set.name}"
            assert result.rejected == (budget < limit), f"{label}: the model's verdict is not the intended one"
            if result.rejected:
                await ClockCycles(self.dut.clk, 200)
                assert len(self.bs.packets) == before, f"{label}: a rejected frame emitted packets"
                assert await self.read_reg(regs.FRAME_NUM) == result.frame_num
            await self.check_slices(spec, result, first, label)

    async def check_slices(self, spec, result, first, label):
        bound = await self.read_reg(regs.FB_BOUND)
        assert bound == result.fb_bound, f"{label}: FB_BOUND {bound}, model {result.fb_bound}"
        if result.rejected:
            return
        for tuser, data in self.packets_of(first, len(result.packets))[1:]:
            assert 8 * len(data) <= spec.budget, \
                f"{label}: slice {slice_of(tuser)} has {8 * len(data)} bits, budget {spec.budget}"
        kinds = Counter(result.mcu_kinds)
        self.logger.info(f"{label}: F {result.fb_current} against the default's {result.fb_default}, "
                         f"{kinds['coded']} coded and {kinds['fallback']} fallback MCUs")
        assert kinds["coded"] and kinds["fallback"], f"{label}: the guard did not choose both ways: {kinds}"


@pyuvm.test()
class AbortInsideRecord(CoverTest):
    """A parity error that ends the frame while the next record's samples are stalled half way."""

    watchdog_cycles = 600_000
    STALL_AFTER = 9

    def stall_pattern(self):
        """Pause the record source once the stall beat is accepted, until the test releases it."""
        while True:
            yield self.rec.accepted_beats >= self.stall_at and not self.released

    async def body(self):
        dut = self.dut
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        banks = [[ANNEX_K_LUMA, ANNEX_K_CHROMA], [scaled_table(ANNEX_K_LUMA, 75), scaled_table(ANNEX_K_CHROMA, 75)]]
        await self.program_qt(banks)
        self.bs.set_backpressure("random")
        self.rec.set_gaps("none")

        def frame(adapt=1):
            return FrameSpec(80, 64, 1, rows_per_slice=2, adapt=adapt, content="random", rng=self.np_rng,
                             qtables=banks[0])

        for number in range(2):
            await self.check_frame(frame(), f"training frame {number}")
        pending = self.encoder.pending
        assert pending is not None, "the model has no pending set after two adaptive frames"

        # a luma AC entry first used inside a slice, with the record after its MCU not the slice's last
        spec = frame()
        columns, mcu_rows = spec.mcu_grid()
        per_slice = columns * spec.rows_per_slice
        first_use = self.first_uses(spec, huffman.TABLE_AC_LUMA)
        choices = sorted(symbol for symbol, position in first_use.items()
                         if 4 <= position < columns * mcu_rows - 3 and (position + 2) % per_slice)
        assert choices, "no luma AC symbol is first used where the next record can be stalled"
        symbol = self.rng.choice(choices)
        position = first_use[symbol]
        target = (huffman.TABLE_AC_LUMA, symbol)
        await self.corrupt_entry(pending, *target)

        # the stall falls inside the record after the failing MCU
        stalled = position + 1
        starts = [0]
        for record in spec.records:
            starts.append(starts[-1] + len(record.beats))
        base = self.rec.accepted_beats
        self.stall_at = base + starts[stalled] + self.STALL_AFTER
        self.released = False
        self.rec.source.set_pause_generator(self.stall_pattern())
        await self.write_reg(regs.IRQ_EN, regs.event_mask("PARITY"))

        label = f"parity error at MCU {position} with record {stalled} stalled"
        result, first = await self.run_frame(spec, label=label, wait=False, parity_fail=target)
        assert result.aborted and result.abort_position == position, \
            f"{label}: the model aborts at {result.abort_position}"
        waited = 0
        while int(dut.irq.value) == 0:
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < 100_000, f"{label}: no parity interrupt"
        accepted = self.rec.accepted_beats - base
        self.logger.info(f"{label}: parity interrupt with {accepted - starts[stalled]} of the "
                         f"{starts[stalled + 1] - starts[stalled]} beats of record {stalled} accepted")
        assert starts[stalled] + 2 <= accepted < starts[stalled + 1], \
            f"{label}: {accepted} beats accepted at the parity error, record {stalled} spans beats " \
            f"{starts[stalled]} to {starts[stalled + 1] - 1}, so the error did not meet a record half way"
        await ClockCycles(dut.clk, 300)
        self.released = True
        self.rec.source.clear_pause_generator()
        self.rec.source.pause = False
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.finish_frame(result, first)

        # every record presented after the error is discarded, the stalled one may be
        self.check_aborted(spec, result, first, label)
        later = len(spec.records) - stalled - 1
        extra = await self.read_reg(regs.cnt_addr("EXTRA_REC"))
        self.logger.info(f"{label}: CNT_EXTRA_REC {extra} with {later} records after the stalled one")
        assert later <= extra <= later + 1, \
            f"{label}: CNT_EXTRA_REC {extra}, {later} records followed the stalled one"
        event = await self.check_events()
        assert event & regs.event_mask("PARITY", "EXTRA_REC") == regs.event_mask("PARITY", "EXTRA_REC"), \
            f"{label}: EVENT {regs.event_names(event)}"
        assert not event & regs.event_mask("FRAME_DONE"), f"{label}: FRAME_DONE raised for an aborted frame"
        await self.check_status_set(label)

        # the block goes on with the default set
        spec = frame(adapt=0)
        result, _ = await self.check_frame(spec, "frame after the abort")
        assert result.table_set.name == "default" and not result.aborted


@pyuvm.test()
class HeaderOnlyWhileQueueFull(CoverTest):
    """Output stopped until records back up, then a header-only record at the next MCU position."""

    watchdog_cycles = 400_000
    NO_PROGRESS = 3000

    async def body(self):
        dut = self.dut
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        self.rec.set_gaps("none")
        for chroma, width, height in ((1, 128, 64), (3, 96, 48)):
            self.bs.set_backpressure("stop")
            spec = FrameSpec(width, height, chroma, rows_per_slice=1023, content="max", rng=self.np_rng,
                             qtables=([1] * 64, [1] * 64))
            await self.program_frame(spec)
            records = list(spec.records)
            label = f"header-only record behind a full queue, {spec.label()}"

            # one record at a time until one is not taken
            taken = len(self.rec.accepted_last)
            stuck = None
            for index, record in enumerate(records):
                done = len(self.rec.accepted_last)
                self.rec.send_beats(record.stream())
                quiet = 0
                while len(self.rec.accepted_last) == done and quiet < self.NO_PROGRESS:
                    await ClockCycles(dut.clk, 50)
                    quiet += 50
                if len(self.rec.accepted_last) == done:
                    stuck = index
                    break
            assert stuck is not None and stuck + 2 < len(records), \
                f"{label}: records did not back up before the last MCU (stuck at {stuck} of {len(records)})"
            header_only = stuck + 1
            records[header_only] = short(records[header_only], len(records[header_only].beats) - 1)
            spec.records = records
            self.rec.send_beats(beat_stream(records[header_only:]))
            self.logger.info(f"{label}: record {stuck} waits, record {header_only} is header-only")

            result = self.predict(spec)
            assert result.events["SHORT_REC"] == 1 and result.mcu_kinds[header_only] == "fill", \
                f"{label}: the model codes MCU {header_only} as {result.mcu_kinds[header_only]}"
            first = len(self.bs.packets)
            self.scoreboard.expect(result.packets, label)
            await ClockCycles(dut.clk, 500)
            assert len(self.rec.accepted_last) - taken == stuck, f"{label}: records moved while the output was stopped"
            assert len(self.bs.packets) == first, f"{label}: a packet left while TREADY was low"

            # the output runs only until the waiting record is taken, so the header-only one meets full slots
            self.bs.set_backpressure("none")
            while len(self.rec.accepted_last) - taken == stuck:
                await RisingEdge(dut.clk)
            self.bs.set_backpressure("stop")
            await ClockCycles(dut.clk, 1000)
            self.logger.info(f"{label}: {len(self.rec.accepted_last) - taken} records taken with the output "
                             f"stopped again")

            self.bs.set_backpressure("random")
            await self.finish_frame(result, first)
            self.check_stream(result, first, label)
            event = await self.check_events()
            assert event & regs.event_mask("SHORT_REC"), f"{label}: EVENT.SHORT_REC clear"


@pyuvm.test()
class SliceBytesMaxMeeting(CoverTest):
    """A write to SLICE_BYTES_MAX swept across the cycle in which a slice's byte count is taken."""

    watchdog_cycles = 600_000
    LEAD = 12
    READ_OFFSETS = range(-4, 9)
    WRITE_OFFSETS = range(-3, 4)

    async def body(self):
        await self.program_qt([[ANNEX_K_LUMA, ANNEX_K_CHROMA], [ANNEX_K_LUMA, ANNEX_K_CHROMA]])
        self.bs.set_backpressure("random")
        large = FrameSpec(8, 8, 0, rows_per_slice=1, content="random", rng=self.np_rng,
                          qtables=(ANNEX_K_LUMA, ANNEX_K_CHROMA))
        small = FrameSpec(8, 8, 0, rows_per_slice=1, content="flat", rng=self.np_rng,
                          qtables=(ANNEX_K_LUMA, ANNEX_K_CHROMA))
        large_bytes = len(self.dry_run(large).packets[1][1])
        small_bytes = len(self.dry_run(small).packets[1][1])
        assert large_bytes > small_bytes, f"slice sizes {large_bytes} and {small_bytes} do not differ"

        # the edge at which SLICE_BYTES takes the small slice's count, from reads that complete around TLAST
        fresh = {}
        for offset in self.READ_OFFSETS:
            await self.check_frame(large, "large slice")
            tlast, (completed, value, _) = await self.held_tlast_frame(small, regs.SLICE_BYTES, False, offset)
            assert value in (large_bytes, small_bytes), f"SLICE_BYTES read {value} at TLAST {offset:+d}"
            fresh[completed - tlast] = value == small_bytes
        taken = sorted(offset for offset, new in fresh.items() if new)
        assert taken and not all(fresh.values()), \
            f"SLICE_BYTES did not change inside the reads at TLAST {min(fresh):+d} to {max(fresh):+d}: {fresh}"
        assert all(fresh[offset] == (offset >= taken[0]) for offset in fresh), \
            f"SLICE_BYTES reads around TLAST are not one step: {fresh}"

        # a read that completes two edges after the change is the first to return it
        change = taken[0] - 2
        self.logger.info(f"SLICE_BYTES changes at TLAST {change:+d}")

        # writes from before to after the take: the take wins in its own cycle, a later write clears it
        outcome = {}
        for offset in self.WRITE_OFFSETS:
            await self.check_frame(large, "large slice")
            assert await self.read_reg(regs.SLICE_BYTES_MAX) == large_bytes
            tlast, (completed, _, error) = await self.held_tlast_frame(small, regs.SLICE_BYTES_MAX, True,
                                                                      change + offset)
            assert not error, "PSLVERR on a write to SLICE_BYTES_MAX"
            relative = completed - tlast - change
            seen = await self.read_reg(regs.SLICE_BYTES_MAX)
            outcome[relative] = seen
            expected = small_bytes if relative <= 0 else 0
            assert await self.read_reg(regs.SLICE_BYTES) == small_bytes
            assert seen == expected, \
                f"a write to SLICE_BYTES_MAX completing {relative:+d} from the cycle of the take leaves {seen}, " \
                f"expected {expected} (large slice {large_bytes}, small slice {small_bytes})"
        self.logger.info(f"SLICE_BYTES_MAX after writes by edge from the take: {outcome}")
        assert set(outcome) >= {-1, 0, 1}, f"the writes missed the cycle of the take: {sorted(outcome)}"

    async def held_tlast_frame(self, spec, addr, write, offset):
        """Run a one-slice frame whose last beat transfers at an edge chosen here, with an APB access to addr
        completing offset edges from it; returns (TLAST edge, (completion edge, PRDATA, PSLVERR)).
        """
        dut = self.dut
        await self.program_frame(spec)
        result = self.predict(spec)
        first = len(self.bs.packets)
        self.scoreboard.expect(result.packets, f"held TLAST {spec.label()}")
        self.bs.set_backpressure("stop")
        self.rec.send_beats(beat_stream(spec.records))

        # step every beat but the last by hand
        lasts = 0
        while True:
            await FallingEdge(dut.clk)
            if dut.bs_tvalid.value != 1:
                continue
            if dut.bs_tlast.value == 1 and lasts == len(result.packets) - 1:
                break
            lasts += int(dut.bs_tlast.value)
            dut.bs_tready.value = 1
            await RisingEdge(dut.clk)
            dut.bs_tready.value = 0

        tlast = cycles_now() + self.LEAD
        access = cocotb.start_soon(apb_transfer(dut, tlast + offset - 2, addr, write, 0))
        await at_edge(dut, tlast - 1)
        await FallingEdge(dut.clk)
        assert dut.bs_tvalid.value == 1 and dut.bs_tlast.value == 1, "the held last beat is gone"
        dut.bs_tready.value = 1
        await RisingEdge(dut.clk)
        dut.bs_tready.value = 0
        response = await access
        assert response[0] == tlast + offset, \
            f"the APB access completed at TLAST {response[0] - tlast:+d}, planned {offset:+d}"
        self.bs.set_backpressure("random")
        await self.finish_frame(result, first)
        self.check_stream(result, first, f"held TLAST {spec.label()}")
        await self.check_events()
        return tlast, response


def sparse_ready(period):
    """Output pause pattern that lets one beat through in every period cycles."""
    while True:
        yield False
        yield from [True] * (period - 1)


@pyuvm.test()
class LinkSliceEndsOutputFull(LinkTest):
    """Noise MBs at quantization entries of 2 behind an output that takes one beat in 8 to 16 cycles.

    The block makes bytes faster than the output takes them, so the output queue stays full and slice
    ends and slice openings wait for room.
    """

    watchdog_cycles = 1_500_000
    PERIODS = (16, 12, 8)

    async def body(self):
        dut = self.dut
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        await self.program_qt([[[2] * 64, [2] * 64], [[2] * 64, [2] * 64]])
        self.rec.set_gaps("none")
        self.store.set_backpressure()
        width, height = 64, 48
        held = [0, 0]

        async def watch_output():
            while True:
                await RisingEdge(dut.clk)
                if dut.bs_tvalid.value == 1:
                    held[int(dut.bs_tready.value == 1)] += 1

        for number, period in enumerate(self.PERIODS):
            self.bs.sink.set_pause_generator(sparse_ready(period))
            spec = LinkSpec(width, height, noise_planes(width, height, self.np_rng), rows_per_slice=1, lambda_=0)
            self.build_records(spec)
            label = f"{spec.label()} frame {number}, one output beat in {period} cycles"
            held[:] = [0, 0]
            watcher = cocotb.start_soon(watch_output())
            await self.link_frame(spec, label)
            watcher.cancel()
            await self.check_events()

            # TVALID waits in nearly every cycle that TREADY is low, so the queue was never drained
            waiting, moved = held
            self.logger.info(f"{label}: TVALID high for {waiting} cycles with TREADY low, {moved} beats moved")
            assert moved and waiting >= (period - 1) * moved * 9 // 10, \
                f"{label}: TVALID high with TREADY low for only {waiting} cycles over {moved} beats"
        self.bs.set_backpressure("none")
