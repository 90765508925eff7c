"""Link-mode errors through jv_venc: write errors, region checks, record errors and parity errors."""

import copy

import pyuvm
from cocotb.triggers import ClockCycles

from venc_env import regs
from venc_link import (
    RESP_DECERR,
    RESP_SLVERR,
    LinkScene,
    LinkSpec,
    LinkTest,
    layout_for,
    link_banks,
    moved_source,
    prediction_rows,
)
from jv_model import huffman, link, records

SKIP, INTER = link.MB_SKIP, link.MB_INTER
PARITY_BIT = 21
TABLE_BASES = (0, 12, 174, 186, 348)


def code_table_index(table, symbol):
    """Word of a symbol in a half of the code table ("Joist-VENC unit interfaces", section on RAMs)."""
    if table in (huffman.TABLE_AC_LUMA, huffman.TABLE_AC_CHROMA):
        if symbol == huffman.EOB:
            position = 0
        elif symbol == huffman.ZRL:
            position = 1
        else:
            position = (symbol >> 4) * 10 + (symbol & 0xF) + 1
    else:
        position = symbol
    return TABLE_BASES[table] + position


def code_table_half(top, half):
    """The mem_q array of one half of jv_huff's code table."""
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

    walk(top.u_venc.u_huff.u_code, "u_venc.u_huff.u_code", 0)
    chosen = [handle for path, handle in found if f"[{half}]" in path]
    assert len(chosen) == 1, f"code table half {half}: mem_q arrays {[path for path, _ in found]}"
    return chosen[0]


def break_parity(top, half, entries):
    """Flip the parity bit of code table entries; code and length stay intact."""
    memory = code_table_half(top, half)
    for table, symbol in entries:
        index = code_table_index(table, symbol)
        word = int(memory[index].value)
        memory[index].value = word ^ (1 << PARITY_BIT)
    return memory


def vectors_into(rows, invalid, columns):
    """Vectors that make every MB next to an invalid row predict from it, and zero vectors in it."""
    vectors = {}
    for y in range(rows):
        for x in range(columns):
            if y in invalid:
                vectors[(x, y)] = (0, 0)
            elif y + 1 in invalid:
                vectors[(x, y)] = (x - 1, 16)
            elif y - 1 in invalid:
                vectors[(x, y)] = (1 - x, -16)
    return vectors


def entries_of(decision):
    return {(symbol.table, symbol.value) for symbol in decision.symbols}


class LinkErrorTest(LinkTest):
    """Link tests that check the reference map's effect on the frame after an error."""

    async def start(self, quality=70, pauses="random", seed=1):
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        self.banks = link_banks(quality, quality)
        await self.program_qt(self.banks)
        self.backpressure(pauses, seed=seed)

    def still_spec(self, width, height, invalid=(), **fields):
        """A frame whose source is the reference, moved into the MBs next to the invalid rows from them."""
        columns, rows = -(-width // 16), -(-height // 16)
        reference = self.reference_for(LinkSpec(width, height, None))
        vectors = {(x, y): (0, 0) for y in range(rows) for x in range(columns)}
        vectors.update(vectors_into(rows, set(invalid), columns))
        fields.setdefault("vrange", (16, 16))
        spec = LinkSpec(width, height, moved_source(reference, vectors, self.np_rng, noise=0), vectors=vectors,
                        **fields)
        self.build_records(spec)
        return spec

    def without_marks(self, spec):
        """The model's result for the frame as if no row were pending invalid at its start."""
        trial = copy.deepcopy(self.encoder)
        trial.pending_rows = set()
        return trial.encode_frame(spec.desc(), copy.deepcopy(self.qt), spec.records)

    async def respects(self, width, height, invalid, label, need_inter=False, **fields):
        """The next frame predicts nothing from the invalid rows, where it would without them."""
        invalid = set(invalid)
        assert invalid, f"{label}: no invalid row to respect"
        assert set(self.encoder.pending_rows) == invalid, \
            f"{label}: the model holds pending rows {sorted(self.encoder.pending_rows)}, expected {sorted(invalid)}"
        spec = self.still_spec(width, height, invalid, **fields)
        free = self.without_marks(spec)
        outcome = await self.link_frame(spec, label)
        result = outcome.result
        assert not result.intra_frame, f"{label}: the frame is coded as an intra frame"
        rows = result.rows
        avoided = 0
        for decision, unmarked in zip(result.decisions, free.decisions):
            reads = prediction_rows(decision.y, decision.mv[1], rows)
            if decision.y in invalid:
                assert decision.mb_type not in (SKIP, INTER), f"{label}: MB ({decision.x}, {decision.y}) is " \
                    f"{decision.type_name} in invalid row {decision.y}"
                avoided += int(unmarked.mb_type == SKIP)
            if invalid & set(reads):
                assert INTER not in decision.costs, f"{label}: MB ({decision.x}, {decision.y}) may be inter " \
                    f"reading rows {reads}"
                avoided += int(unmarked.mb_type == INTER)
        assert avoided, f"{label}: without the invalid rows no MB would have predicted from them"
        inter = sum(1 for decision in free.decisions
                    if decision.mb_type == INTER and invalid & set(prediction_rows(decision.y, decision.mv[1], rows)))
        self.logger.info(f"{label}: {avoided} MBs kept from predicting from rows {sorted(invalid)}, {inter} of "
                         "them inter")
        assert inter or not need_inter, f"{label}: without the invalid rows no inter MB would have read them"
        return outcome


@pyuvm.test()
class AxiWriteErrors(LinkErrorTest):
    """SLVERR and DECERR on luma and chroma tiles raise AXI_ERR and keep the next frame off the rows.

    The frame after next predicts from the rows again, and stray responses between frames only raise AXI_ERR.
    """

    watchdog_cycles = 3_000_000

    ROUNDS = [
        ("random", {(1, 1, "luma"): RESP_SLVERR, (2, 2, "chroma"): RESP_DECERR}),
        ("stall", {(0, 0, "chroma"): RESP_SLVERR, (3, 3, "luma"): RESP_DECERR, (3, 3, "chroma"): RESP_SLVERR}),
        ("bursty", {(2, 1, "luma"): RESP_DECERR, (0, 3, "luma"): RESP_DECERR}),
    ]

    async def body(self):
        await self.start(quality=70)
        # only AXI_ERR drives irq_o here
        await self.write_reg(regs.IRQ_EN, regs.event_mask("AXI_ERR"))
        width, height = 64, 64
        layout = layout_for(4, 4, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0)
        spec = LinkSpec(width, height, scene.frame(0), layout=layout)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()

        for number, (pauses, errors) in enumerate(self.ROUNDS):
            self.backpressure(pauses, seed=30 + number)
            rows = sorted({y for _, y, _ in errors})
            spec = self.still_spec(width, height, layout=layout, write_errors=errors)
            label = f"round {number}: {len(errors)} error responses in rows {rows}"
            outcome = await self.link_frame(spec, label)
            assert outcome.lost_rows == rows, f"{label}: rows {outcome.lost_rows} lost"
            await ClockCycles(self.dut.clk, 2)
            assert int(self.dut.irq.value) == 1, f"{label}: irq_o low after the error responses"
            event = await self.check_events(extra={"AXI_ERR": len(errors)})
            assert event & regs.event_mask("AXI_ERR"), f"{label}: EVENT.AXI_ERR clear"

            await self.respects(width, height, rows, f"round {number}: frame after the errors", need_inter=True,
                                layout=layout)
            await self.check_events()

            assert int(self.dut.irq.value) == 0, f"round {number}: irq_o high before the stray responses"
            strays = len(self.store.strays)
            for response in (RESP_SLVERR, RESP_DECERR, 0):
                await self.store.stray(response)
            for _ in range(100):
                if len(self.store.strays) == strays + 3:
                    break
                await ClockCycles(self.dut.clk, 50)
            assert len(self.store.strays) == strays + 3, f"round {number}: stray responses not accepted"
            await ClockCycles(self.dut.clk, 2)
            assert int(self.dut.irq.value) == 1, f"round {number}: irq_o low after stray error responses"
            await self.check_events(extra={"AXI_ERR": 2})

            spec = self.still_spec(width, height, layout=layout)
            outcome = await self.link_frame(spec, f"round {number}: rows rewritten")
            again = [decision.type_name for decision in outcome.result.decisions if decision.y in rows]
            assert "skip" in again or "inter" in again, \
                f"round {number}: rows {rows} are not predicted from after they were rewritten: {again}"
            await self.check_events()


@pyuvm.test()
class RegionEdges(LinkErrorTest):
    """Vectors past every frame edge and corner, of 16 rows and more, against invalid rows at and off the edges."""

    watchdog_cycles = 3_000_000

    # (width, height, invalid rows, {(x, y): vector}, MBs whose inter check passes)
    ROUNDS = [
        (64, 64, (0, 3), {
            (0, 0): (0, 16), (1, 0): (-40, -40), (2, 0): (0, 17), (3, 0): (40, -40),
            (0, 1): (0, -1), (1, 1): (0, -40), (2, 1): (-40, 0), (3, 1): (40, 0),
            (0, 2): (0, 1), (1, 2): (0, 40), (2, 2): (-40, -40), (3, 2): (40, 0),
            (0, 3): (0, -16), (1, 3): (0, -17), (2, 3): (40, 40), (3, 3): (-40, 40),
        }, {(0, 0), (2, 0), (2, 1), (3, 1), (3, 2), (0, 3), (1, 3)}),
        (64, 80, (2,), {
            (0, 0): (0, 16), (1, 0): (0, 17), (2, 0): (0, 32), (3, 0): (0, 33),
            (0, 1): (0, -40), (1, 1): (0, 16), (2, 1): (0, -16), (3, 1): (0, 1),
            (0, 2): (0, 16), (1, 2): (0, -16), (2, 2): (0, 0), (3, 2): (0, 8),
            (0, 3): (0, 40), (1, 3): (0, -1), (2, 3): (0, 16), (3, 3): (0, -17),
            (0, 4): (0, -16), (1, 4): (0, -17), (2, 4): (0, -32), (3, 4): (0, -48),
        }, {(0, 0), (0, 1), (2, 1), (0, 2), (1, 2), (0, 3), (2, 3), (0, 4), (3, 4)}),
        (64, 64, (1, 2), {
            (0, 0): (-40, -40), (1, 0): (40, -40), (2, 0): (0, -16), (3, 0): (0, -100),
            (0, 1): (0, -16), (1, 1): (0, -17), (2, 1): (0, 0), (3, 1): (0, 16),
            (0, 2): (0, 16), (1, 2): (0, 33), (2, 2): (0, -16), (3, 2): (0, -32),
            (0, 3): (0, 40), (1, 3): (-40, 40), (2, 3): (40, 100), (3, 3): (0, 16),
        }, {(0, 0), (1, 0), (2, 0), (3, 0), (0, 1), (1, 1), (0, 2), (1, 2), (3, 2), (0, 3), (1, 3), (2, 3),
            (3, 3)}),
    ]

    async def body(self):
        await self.start(quality=80, pauses="random", seed=40)
        for number, (width, height, invalid, vectors, passing) in enumerate(self.ROUNDS):
            self.backpressure(("random", "bursty", "stall")[number], seed=40 + number)
            columns, rows = -(-width // 16), -(-height // 16)
            layout = layout_for(columns, rows, self.rng)
            scene = LinkScene(width, height, self.np_rng, pan=(0, 0), fresh=0, roles=("pan",))
            spec = LinkSpec(width, height, scene.frame(0), layout=layout, vrange=(64, 128))
            self.build_records(spec)
            await self.link_frame(spec, f"round {number}: intra frame")
            await self.check_events()

            errors = {(row % columns, row, ("luma", "chroma")[row % 2]): (RESP_SLVERR, RESP_DECERR)[index % 2]
                      for index, row in enumerate(invalid)}
            spec = self.still_spec(width, height, layout=layout, vrange=(64, 128), write_errors=errors)
            await self.link_frame(spec, f"round {number}: errors in rows {invalid}")
            await self.check_events(extra={"AXI_ERR": len(errors)})

            reference = self.reference_for(spec)
            source = moved_source(reference, vectors, self.np_rng, noise=1)
            spec = LinkSpec(width, height, source, layout=layout, vrange=(64, 128), lambda_=64, vectors=vectors)
            self.build_records(spec)
            label = f"round {number}: vectors against invalid rows {invalid}"
            outcome = await self.link_frame(spec, label)
            chosen = 0
            for decision in outcome.result.decisions:
                where = (decision.x, decision.y)
                assert decision.skip_ok == (decision.y not in invalid), f"{label}: MB {where} skip check"
                assert decision.inter_ok == (where in passing), \
                    f"{label}: MB {where} vector {decision.mv} inter check {decision.inter_ok}"
                assert (INTER in decision.costs) == (where in passing), f"{label}: MB {where} inter candidate"
                chosen += int(decision.mb_type == INTER)
            assert chosen * 2 >= len(passing), f"{label}: only {chosen} of {len(passing)} passing MBs are inter"
            await self.check_events()


class RecordErrorTest(LinkErrorTest):
    width, height = 48, 64

    async def damaged(self, label, damage, rows_per_slice=1, expected=None):
        """A still frame whose records damage() changes, then the frame that respects its invalid rows."""
        spec = self.still_spec(self.width, self.height, rows_per_slice=rows_per_slice, layout=self.layout)
        spec.records = damage(spec.records)
        outcome = await self.link_frame(spec, label)
        result = outcome.result
        shapes = [(item.kind, item.coded) for item in result.slices]
        if expected is not None:
            assert shapes == expected, f"{label}: slices {shapes}, expected {expected}"
        assert result.events["FRAME_DONE"] == 1
        await self.check_events()
        await self.respects(self.width, self.height, result.marked_rows, f"{label}, next frame",
                            rows_per_slice=rows_per_slice, layout=self.layout)
        await self.check_events()
        return outcome

    async def prepare(self, pauses, seed):
        await self.start(quality=75, pauses=pauses, seed=seed)
        self.layout = layout_for(3, 4, self.rng)
        scene = LinkScene(self.width, self.height, self.np_rng, pan=(1, 0), fresh=0)
        spec = LinkSpec(self.width, self.height, scene.frame(0), layout=self.layout)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame")
        await self.check_events()


@pyuvm.test()
class ShortAndLongRecords(RecordErrorTest):
    """Short and overlong records at the first, a middle and the last MB of a slice and the last MB of the frame."""

    watchdog_cycles = 3_000_000

    async def body(self):
        await self.prepare("random", 50)
        # 3 columns, 4 rows: with one row per slice, slices 0-2, 3-5, 6-8, 9-11
        await self.damaged("short at the first MB of slice 1",
                           lambda good: good[:3] + [records.short(good[3], 40)] + good[4:],
                           expected=[("whole", 3), ("empty", 0), ("whole", 3), ("whole", 3)])
        self.backpressure("bursty", seed=51)
        await self.damaged("overlong mid-slice 2, short at the last MB of slice 0",
                           lambda good: good[:2] + [records.short(good[2], 1)] + good[3:7] +
                           [records.overlong(good[7], 3)] + good[8:],
                           expected=[("ended", 2), ("whole", 3), ("ended", 1), ("whole", 3)])
        self.backpressure("stall", seed=52)
        await self.damaged("overlong at the last MB of the frame",
                           lambda good: good[:11] + [records.overlong(good[11], 1)],
                           expected=[("whole", 3), ("whole", 3), ("whole", 3), ("ended", 2)])
        self.backpressure("random", seed=53)
        await self.damaged("short on the header beat mid-slice, two rows per slice",
                           lambda good: good[:4] + [records.short(good[4], 72)] + good[5:],
                           rows_per_slice=2, expected=[("ended", 4), ("whole", 6)])


@pyuvm.test()
class MisplacedRecords(RecordErrorTest):
    """Records ahead across none, one and two slice boundaries, onto first and later MBs, behind and outside."""

    watchdog_cycles = 3_000_000

    async def body(self):
        await self.prepare("random", 60)
        await self.damaged("ahead onto the first MB of the next slice, then ahead inside a slice",
                           lambda good: [good[i] for i in (0, 1, 3, 2, 4, 5, 6, 8, 7, 9, 10, 11)],
                           expected=[("ended", 2), ("whole", 3), ("ended", 1), ("whole", 3)])
        self.backpressure("bursty", seed=61)
        await self.damaged("behind, outside, then ahead across two boundaries onto a later MB",
                           lambda good: good[:3] + [records.record_at(good[1], 1, 0),
                                                    records.record_at(good[4], 3, 1),
                                                    records.record_at(good[5], 0, 4)] + [good[3], good[10]],
                           expected=[("whole", 3), ("ended", 1), ("empty", 0), ("empty", 0)])
        self.backpressure("stall", seed=62)
        await self.damaged("ahead across two boundaries onto the first MB of a slice",
                           lambda good: good[:4] + good[9:],
                           expected=[("whole", 3), ("ended", 1), ("empty", 0), ("whole", 3)])
        self.backpressure("random", seed=63)
        await self.damaged("ahead inside a slice of two rows, the rest of the slice after it",
                           lambda good: [good[i] for i in (0, 1, 2, 4, 3, 5, 6, 7, 8, 9, 10, 11)],
                           rows_per_slice=2, expected=[("ended", 3), ("whole", 6)])


@pyuvm.test()
class CutShortLink(RecordErrorTest):
    """Frames cut short mid-slice and at a slice boundary by the next start-of-frame record."""

    watchdog_cycles = 3_000_000

    async def body(self):
        await self.prepare("random", 70)
        for number, (kept, rows_per_slice, expected) in enumerate((
                (4, 1, [("whole", 3), ("ended", 1), ("empty", 0), ("empty", 0)]),
                (6, 1, [("whole", 3), ("whole", 3), ("empty", 0), ("empty", 0)]),
                (8, 2, [("whole", 6), ("ended", 2)]))):
            self.backpressure(("random", "bursty", "stall")[number], seed=70 + number)
            label = f"cut after {kept} records, {rows_per_slice} rows per slice"
            spec = self.still_spec(self.width, self.height, rows_per_slice=rows_per_slice, layout=self.layout)
            spec.records = spec.records[:kept]
            marked = set()
            unmarked = []

            def make_second(reference, rows_per_slice=rows_per_slice, expected=expected):
                for index, (kind, _) in enumerate(expected):
                    if kind != "whole":
                        marked.update(range(index * rows_per_slice, min((index + 1) * rows_per_slice, 4)))
                vectors = {(x, y): (0, 0) for y in range(4) for x in range(3)}
                vectors.update(vectors_into(4, marked, 3))
                second = LinkSpec(self.width, self.height, moved_source(reference, vectors, self.np_rng, noise=0),
                                  rows_per_slice=rows_per_slice, layout=self.layout, vectors=vectors)
                self.build_records(second, reference=reference)
                unmarked.append(self.without_marks(second))
                return second

            first, second, _ = await self.link_pair(spec, make_second, label)
            shapes = [(item.kind, item.coded) for item in first.result.slices]
            assert shapes == expected, f"{label}: slices {shapes}, expected {expected}"
            assert first.result.events["CUT_SHORT"] == 1, f"{label}: the model did not cut the frame"
            avoided = 0
            for decision, free in zip(second.result.decisions, unmarked[0].decisions):
                reads = set(prediction_rows(decision.y, decision.mv[1], 4))
                if decision.y in marked:
                    assert decision.mb_type not in (SKIP, INTER), \
                        f"{label}: next frame MB ({decision.x}, {decision.y}) is {decision.type_name}"
                if marked & reads:
                    assert INTER not in decision.costs, f"{label}: next frame MB ({decision.x}, {decision.y}) " \
                        f"may be inter reading rows {sorted(reads)}"
                avoided += int(free.mb_type == SKIP and decision.y in marked)
                avoided += int(free.mb_type == INTER and bool(marked & reads))
            assert avoided, f"{label}: without the invalid rows no MB of the next frame would have read them"
            await self.check_events()


class ParityTest(LinkErrorTest):
    async def built_set(self, width, height, scene, layout):
        """Two adaptive frames: the second installs a built set, whose lengths its header carries."""
        for number in range(2):
            spec = LinkSpec(width, height, scene.frame(number), adapt=1, layout=layout)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"adaptive frame {number}")
            await self.check_events()
        assert outcome.result.lengths_carried and outcome.result.set_id != 0
        assert self.encoder.current.name != "default"
        return int(self.encoder.current.name[-1])

    async def parity_frame(self, spec, entry, half, label):
        memory = break_parity(self.dut, half, [entry])
        word = int(memory[code_table_index(*entry)].value)
        self.logger.info(f"{label}: parity bit of table {entry[0]} symbol {entry[1]:#x} flipped in half {half}, "
                         f"word 0x{word:06x}")
        outcome = await self.link_frame(spec, label, parity=[entry])
        result = outcome.result
        truncated = [item.index for item in result.slices if item.kind == "parity"]
        assert truncated, f"{label}: the model truncates no slice"
        assert result.events["FRAME_DONE"] == 1 and result.events["PARITY"] == len(truncated)
        sets = [item.set_id for item in result.slices]
        self.logger.info(f"{label}: slices {truncated} truncated, slice sets {sets}")
        event = await self.check_events()
        assert event & regs.event_mask("PARITY", "FRAME_DONE") == regs.event_mask("PARITY", "FRAME_DONE"), \
            f"{label}: EVENT {self.describe_events(event)}"
        return outcome


@pyuvm.test()
class ParityMbData(ParityTest):
    """Parity errors on luma look-ups in the first slice and side look-ups in the last slice of link frames."""

    watchdog_cycles = 4_000_000

    async def body(self):
        await self.start(quality=75, pauses="random", seed=80)
        width, height = 64, 64
        layout = layout_for(4, 4, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(1, 1), fresh=1)

        # a luma entry first looked up after the first MB of slice 0
        half = await self.built_set(width, height, scene, layout)
        spec = LinkSpec(width, height, scene.frame(2), layout=layout)
        self.build_records(spec)
        trial = self.dry_link(spec, spec.budget)
        seen = set(entries_of(trial.decisions[0]))
        luma = [entry for decision in trial.decisions[1:4] for entry in sorted(entries_of(decision) - seen)
                if entry[0] in (huffman.TABLE_DC_LUMA, huffman.TABLE_AC_LUMA)]
        assert luma, "no luma entry is first looked up in MBs 1 to 3"
        outcome = await self.parity_frame(spec, luma[0], half, "luma parity error in the first slice")
        result = outcome.result
        assert result.slices[0].kind == "parity" and result.slices[0].parity_at in (1, 2, 3)
        assert any(item.set_id == 0 for item in result.slices[1:]), "no later slice uses the default set"
        await self.respects(width, height, result.marked_rows, "frame after the luma parity error", layout=layout)
        await self.check_events()
        status = regs.status_fields(await self.status())
        assert status["cur_set"] == regs.CUR_SET_DEFAULT, f"STATUS.CUR_SET {status['cur_set']} after the error"

        # a side entry first looked up in the last slice: the vector difference category of 37
        self.backpressure("bursty", seed=81)
        half = await self.built_set(width, height, scene, layout)
        vectors = {(x, y): (0, 0) for y in range(4) for x in range(4)}
        vectors[(1, 3)] = (5, 37)
        source = moved_source(self.reference_for(LinkSpec(width, height, None)), vectors, self.np_rng, noise=1)
        spec = LinkSpec(width, height, source, layout=layout, vectors=vectors, vrange=(16, 48))
        self.build_records(spec)
        trial = self.dry_link(spec, spec.budget)
        earlier = set().union(*(entries_of(decision) for decision in trial.decisions[:12]))
        side = [entry for decision in trial.decisions[12:] for entry in sorted(entries_of(decision) - earlier)
                if entry[0] == huffman.TABLE_SIDE]
        assert side, f"no side entry is first looked up in the last slice: {trial.decisions[13].type_name}"
        outcome = await self.parity_frame(spec, side[0], half, "side parity error in the last slice")
        result = outcome.result
        assert [item.kind for item in result.slices] == ["whole"] * 3 + ["parity"]
        await self.respects(width, height, [3], "frame after the side parity error", layout=layout, vrange=(16, 48))
        await self.check_events()


@pyuvm.test()
class ParityLinkHeader(ParityTest):
    """A parity error while the link frame header reads the code lengths ends the frame after the header."""

    watchdog_cycles = 2_000_000

    async def body(self):
        await self.start(quality=75, pauses="random", seed=90)
        width, height = 48, 48
        layout = layout_for(3, 3, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(1, 0), fresh=1)
        spec = LinkSpec(width, height, scene.frame(0), adapt=1, layout=layout)
        self.build_records(spec)
        await self.link_frame(spec, "adaptive intra frame")
        await self.check_events()
        assert self.encoder.set_pending
        half = int(self.encoder.pending.name[-1])

        self.backpressure("bursty", seed=91)
        entry = (huffman.TABLE_SIDE, 63)
        break_parity(self.dut, half, [entry])
        spec = LinkSpec(width, height, scene.frame(1), adapt=1, layout=layout)
        self.build_records(spec)
        outcome = await self.link_frame(spec, "frame whose header fails parity", parity=[entry])
        result = outcome.result
        assert result.aborted and len(result.packets) == 1 and result.lengths_carried
        event = await self.check_events()
        assert event & regs.event_mask("PARITY") and not event & regs.event_mask("FRAME_DONE"), \
            f"EVENT {self.describe_events(event)}"

        for number in range(2):
            spec = LinkSpec(width, height, scene.frame(2 + number), layout=layout)
            self.build_records(spec)
            outcome = await self.link_frame(spec, f"frame {number} after the header parity error")
            assert outcome.result.intra_frame == (number == 0)
            assert outcome.result.set_id == 0 and outcome.result.lengths_carried == (number == 0)
            await self.check_events()
