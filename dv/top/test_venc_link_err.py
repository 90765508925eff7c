"""Link-mode errors through jv_venc: write errors, region checks, record and parity errors, and reset in traffic."""

import copy
import random
from collections import Counter, deque

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiWriteBus

from venc_agents import LossReport, cycles_now, value_of
from venc_env import FrameSpec, regs
from venc_link import (
    MEMORY_SIZE,
    RESP_DECERR,
    RESP_SLVERR,
    FrameStore,
    LinkEnv,
    LinkScene,
    LinkSpec,
    LinkTest,
    ReferenceRam,
    burst_plan,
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


def header_only(record):
    return records.short(record, len(record.beats) - 1)


def ended_slice_records(good, columns, rows, rows_per_slice, slice_index, offset, kind, cut, header_at=None,
                        next_header_only=False, late=False, last_header_only=False):
    """Records of a frame whose slice ends early at one position, followed by the rest of that slice.

    kind is "short" or "overlong" at the position, with cut beats taken off or added, or "ahead", a record cut
    positions further inside the slice. header_at names a position among the rest of the slice whose record
    is header-only. With next_header_only the first record of the next slice is header-only, and with late the
    last record of the rest comes after it. With last_header_only the frame's last record is header-only.
    Returns the records, the slice shapes and the record events of the specification, section "Errors in the
    link mode".
    """
    size = rows_per_slice * columns
    total = columns * rows
    first = slice_index * size
    end = min(first + size, total)
    position = first + offset
    events = Counter()
    sent = list(good[:position])

    if kind == "short":
        sent.append(records.short(good[position], cut))
        events["SHORT_REC"] += 1
        rest = list(range(position + 1, end))
    elif kind == "overlong":
        sent.append(records.overlong(good[position], cut))
        events["LONG_REC"] += 1
        rest = list(range(position + 1, end))
    else:
        target = position + cut
        assert position < target < end, "an ahead record stays inside its slice"
        sent.append(good[target])
        events["ORDER"] += 1
        rest = [index for index in range(position, end) if index != target]
    assert header_at is None or header_at in rest
    rest_records = [header_only(good[index]) if index == header_at else good[index] for index in rest]
    held = rest_records.pop() if late else None
    sent += rest_records
    shapes = [("whole", min(size, total - start)) for start in range(0, total, size)]
    shapes[slice_index] = ("ended", offset) if offset else ("empty", 0)

    # every position of the frame has passed once the last slice has ended
    if end == total:
        assert not next_header_only and not late and not last_header_only
        events["EXTRA_REC"] += len(rest)
        return sent, shapes, events

    next_end = min(end + size, total)
    if next_header_only:
        sent.append(header_only(good[end]))
        events["SHORT_REC"] += 1
        shapes[slice_index + 1] = ("empty", 0)
        if held is not None:
            sent.append(held)
            events["EXTRA_REC" if next_end == total else "ORDER"] += 1
        sent += good[end + 1:next_end]
        if next_end == total:
            events["EXTRA_REC"] += next_end - end - 1
    else:
        sent.append(good[end])
        if held is not None:
            sent.append(held)
        sent += good[end + 1:next_end]
    sent += good[next_end:]

    if last_header_only:
        assert shapes[-1][0] == "whole", "the last record is header-only only where it is taken at its position"
        sent[-1] = header_only(sent[-1])
        events["SHORT_REC"] += 1
        kept = shapes[-1][1] - 1
        shapes[-1] = ("ended", kept) if kept else ("empty", 0)
    return sent, shapes, events


@pyuvm.test()
class HeaderOnlyInEndedSlice(LinkErrorTest):
    """Header-only records among the rest of a slice that ended early, at the next slice and at the frame's end."""

    watchdog_cycles = 3_000_000

    # label, size, rows per slice and ended_slice_records arguments, in frames of 3 by 4 MBs
    CASES = [
        ("short mid-slice 1, a header-only record in its rest, the frame's last record header-only",
         48, 64, 1, dict(slice_index=1, offset=1, kind="short", cut=20, header_at=5, last_header_only=True)),
        ("ahead at the first MB of slice 1, header-only records in its rest and at slice 2",
         48, 64, 1, dict(slice_index=1, offset=0, kind="ahead", cut=2, header_at=4, next_header_only=True)),
        ("overlong in the last slice, the frame's last record header-only in its rest",
         48, 64, 2, dict(slice_index=1, offset=2, kind="overlong", cut=3, header_at=11)),
        ("short mid-slice 1, header-only at slice 2, the rest of slice 1 after it",
         48, 64, 1, dict(slice_index=1, offset=1, kind="short", cut=50, next_header_only=True, late=True)),
    ]
    RANDOM_CASES = 3

    async def body(self):
        await self.start(quality=75, pauses="random", seed=100)
        self.layout = layout_for(4, 5, self.rng)
        cases = list(self.CASES)
        for number in range(self.RANDOM_CASES):
            cases.append(self.random_case(number))

        for number, (label, width, height, rows_per_slice, plan) in enumerate(cases):
            self.backpressure(("random", "bursty", "stall")[number % 3], seed=100 + number)
            await self.ended_case(label, width, height, rows_per_slice, plan)

    def random_case(self, number):
        """A frame size, slice height, error and header-only records drawn from the test's fixed seed."""
        rng = self.rng
        while True:
            columns, rows = rng.randint(1, 4), rng.randint(2, 5)
            rows_per_slice = rng.randint(1, min(3, rows))
            size, total = rows_per_slice * columns, rows * columns
            count = -(-rows // rows_per_slice)
            slice_index = rng.randrange(count)
            first = slice_index * size
            end = min(first + size, total)
            offset = rng.randrange(end - first)
            position = first + offset
            kinds = ["short", "overlong"] + (["ahead"] if end - position > 2 else [])
            kind = rng.choice(kinds)
            cut = {"short": rng.randint(1, 71), "overlong": rng.randint(1, 4)}.get(kind)
            if kind == "ahead":
                cut = rng.randint(1, end - position - 1)
                rest = [index for index in range(position, end) if index != position + cut]
            else:
                rest = list(range(position + 1, end))
            last_slice = end == total
            next_header_only = not last_slice and (not rest or rng.random() < 0.5)
            header_at = rng.choice(rest) if rest and (last_slice or rng.random() < 0.7) else None
            late = next_header_only and bool(rest) and rng.random() < 0.5
            reaches_last = next_header_only and min(end + size, total) == total
            last_header_only = not last_slice and not reaches_last and rng.random() < 0.4
            if header_at is not None or next_header_only or last_header_only:
                break
        width = 16 * columns - rng.randrange(8)
        height = 16 * rows - rng.randrange(8)
        plan = dict(slice_index=slice_index, offset=offset, kind=kind, cut=cut, header_at=header_at,
                    next_header_only=next_header_only, late=late, last_header_only=last_header_only)
        label = f"random case {number}: {width}x{height}, {rows_per_slice} rows per slice, {kind} at MB " \
            f"{position}, header-only at {header_at}, next slice header-only {next_header_only}, late {late}, " \
            f"last record header-only {last_header_only}"
        return label, width, height, rows_per_slice, plan

    async def ended_case(self, label, width, height, rows_per_slice, plan):
        spec = self.still_spec(width, height, rows_per_slice=rows_per_slice, layout=self.layout)
        columns, rows = spec.grid()
        spec.records, shapes, events = ended_slice_records(spec.records, columns, rows, rows_per_slice, **plan)
        self.logger.info(f"{label}: expecting slices {shapes} and events {dict(events)}")
        outcome = await self.link_frame(spec, label)
        result = outcome.result

        # the model against the specification's outcome, then the block against the model
        seen = [(item.kind, item.coded) for item in result.slices]
        assert seen == shapes, f"{label}: the model's slices {seen}, expected {shapes}"
        for name in ("SHORT_REC", "LONG_REC", "ORDER", "CUT_SHORT", "EXTRA_REC"):
            assert result.events[name] == events[name], \
                f"{label}: the model raises {name} {result.events[name]} times, expected {events[name]}"
        assert result.events["FRAME_DONE"] == 1
        packets = self.bs.packets[outcome.first + 1:outcome.first + len(result.packets)]
        for (kind, coded), packet in zip(shapes, packets):
            length = int.from_bytes(packet.data[-8:-4], "big")
            assert (length == 0) == (kind == "empty"), \
                f"{label}: slice {(packet.tuser >> 20) & 0x1FF} carries {length} data bytes as a {kind} slice"
        await self.check_events()

        marked = result.marked_rows
        assert marked, f"{label}: no row is marked invalid"
        await self.respects(width, height, marked, f"{label}, next frame", rows_per_slice=rows_per_slice,
                            layout=self.layout)
        await self.check_events()


# valid and ready of every port, the block driving ready on the first four and valid on the last three
PORT_HANDSHAKES = {
    "APB": ("apb_penable", "apb_pready"),
    "record": ("rec_tvalid", "rec_tready"),
    "loss": ("loss_valid", "loss_ready"),
    "B": ("axi_bvalid", "axi_bready"),
    "bitstream": ("bs_tvalid", "bs_tready"),
    "AW": ("axi_awvalid", "axi_awready"),
    "W": ("axi_wvalid", "axi_wready"),
}
LOW_IN_RESET = ["apb_pready", "apb_pslverr", "rec_tready", "bs_tvalid", "bs_tlast", "axi_bready", "loss_ready", "irq"]
RESET_ATTEMPTS = 200
RECORD_WINDOW = 8


class SlaveResetStore(FrameStore):
    """The frame store with a reset of its own, so its channels can stay active while the block is in reset."""

    def build_phase(self):
        self.dut = cocotb.top
        bus = AxiWriteBus.from_prefix(self.dut, "axi")
        self.ram = ReferenceRam(bus, self.dut.clk, None, size=MEMORY_SIZE)
        for log in (self.ram.log, self.ram.aw_channel.log, self.ram.w_channel.log, self.ram.b_channel.log):
            log.setLevel("ERROR")
        self.violations = []
        self.expected = deque()
        self.bursts = []
        self.responses = []
        self.strays = []
        self.beats = 0
        self.outstanding = 0
        self.outstanding_max = 0

    def reset_slave(self, asserted):
        """Reset AxiRamWrite and its three channels; bursts in progress are dropped."""
        units = (self.ram, self.ram.aw_channel, self.ram.w_channel, self.ram.b_channel)
        for unit in units if asserted else reversed(units):
            unit.assert_reset(asserted)
        if asserted:
            self.ram.response = None


class SlaveResetEnv(LinkEnv):
    axi_agent = SlaveResetStore


@pyuvm.test()
class ResetMidLinkTraffic(LinkTest):
    """rst_ni during P frames with records, output beats and reference writes in flight, AW, W or B pending.

    No port transfers in reset, every register reads its reset value after it, an APB read, a record, a loss
    report and a write response offered from the first cycle after reset complete at edge 259, and an intra
    and a P frame then match the model.
    """

    env_class = SlaveResetEnv
    watchdog_cycles = 3_000_000

    # (write channel pending at the reset, record offered after it, edges in reset before and after the frame
    # store's own reset)
    ROUNDS = [
        ("AW", "start-of-frame record", 3, 3),
        ("W", "record", 1, 0),
        ("B", "header-only record", 4, 2),
    ]

    def build_phase(self):
        super().build_phase()
        self.failures = []
        self.driven_in_reset = Counter()

    def soft_check(self, condition, text):
        """Record a failure and carry on, so one run reports every deviation."""
        if not condition:
            self.logger.error(text)
            self.failures.append(text)

    async def body(self):
        banks = link_banks(70, 70)
        width, height = 64, 48
        self.layout = layout_for(4, 3, self.rng)
        scene = LinkScene(width, height, self.np_rng, pan=(2, 1), fresh=1)
        frame = 0
        await self.program_qt(banks)
        self.backpressure("random", seed=110)
        # a built set waits at the end of the first frame, and the first frame cut by reset installs it
        spec = LinkSpec(width, height, scene.frame(frame), adapt=1, layout=self.layout)
        self.build_records(spec)
        await self.link_frame(spec, "intra frame before the first reset")
        await self.check_events()

        for number, (channel, probe, before, after) in enumerate(self.ROUNDS):
            label = f"round {number}, {channel} pending"
            frame += 1
            spec = LinkSpec(width, height, scene.frame(frame), adapt=int(number == 0), layout=self.layout)
            self.build_records(spec)
            await self.cut_by_reset(spec, channel, probe, before, after, label, seed=120 + 10 * number)

            await self.program_qt(banks)
            self.backpressure(("bursty", "random", "stall")[number], seed=121 + 10 * number)
            for kind in ("intra", "P"):
                frame += 1
                spec = LinkSpec(width, height, scene.frame(frame), layout=self.layout)
                self.build_records(spec)
                outcome = await self.link_frame(spec, f"{label}: {kind} frame after the reset")
                result = outcome.result
                assert result.intra_frame == (kind == "intra"), f"{label}: {kind} frame coded as intra " \
                    f"{result.intra_frame}"
                if kind == "P":
                    assert any(item.mb_type in (SKIP, INTER) for item in result.decisions), \
                        f"{label}: the P frame after the reset predicts nothing from its reference"
                await self.check_events()

        self.logger.info(f"edges in reset with the far side of each port active: {dict(self.driven_in_reset)}")
        idle = [port for port in PORT_HANDSHAKES if not self.driven_in_reset[port]]
        assert not idle, f"the testbench side of {idle} was never active in reset, so their check is void"
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    async def cut_by_reset(self, spec, channel, probe, before, after, label, seed):
        """Send a P frame and assert rst_ni once the round's traffic is in flight; check reset and what follows."""
        dut = self.dut
        columns, _ = spec.grid()

        # an event that holds irq_o high through the frame
        await self.write_reg(regs.IRQ_EN, regs.EVENT_MASK)
        self.loss.send([LossReport(0x0456, 1, 0)])
        await self.loss.idle()
        await ClockCycles(dut.clk, 3)
        assert dut.irq.value == 1, f"{label}: irq_o low before the frame"

        await self.program_link(spec)
        result = self.link_model.encode(self, spec)
        assert not result.rejected and not result.intra_frame, f"{label}: the frame to cut is not a P frame"
        assert result.set_id != 0 or not spec.adapt, f"{label}: the frame does not install the built set"
        target = 1 - self.written
        self.scoreboard.expect(result.packets, f"{label}: frame cut by reset")
        plan = burst_plan(spec.layout, target, columns, result)
        self.store.expect(plan)
        packets_before = len(self.bs.packets)
        bursts_before = len(self.store.bursts)
        responses_before = len(self.store.responses)
        self.rec.set_gaps("random", seed=seed)
        self.rec.send_beats(records.beat_stream(spec.records))

        attempt = await self.reset_moment(channel, packets_before, len(result.packets), seed, label)
        packets = len(self.bs.packets) - packets_before
        bursts = len(self.store.bursts) - bursts_before
        responded = len(self.store.responses) - responses_before
        self.logger.info(f"{label}: reset at cycle {cycles_now()}, try {attempt}, with {packets} of "
                         f"{len(result.packets)} packets out, {bursts} of {len(plan)} bursts issued, {responded} "
                         f"answered, {self.store.outstanding} without response, {self.rec.accepted_beats} record "
                         "beats taken")
        assert packets < len(result.packets), f"{label}: the frame was out before the reset"
        assert dut.irq.value == 1, f"{label}: irq_o low before the reset"

        sent = {"start-of-frame record": spec.records[0], "record": spec.records[5],
                "header-only record": header_only(spec.records[7])}[probe]
        release, watcher = await self.reset_sequence(sent, before, after, label)
        await self.first_transfers(release, sent, label)
        self.logger.info(f"{label}: rst_ni low for {await watcher} edges")

        # the cut frame: the tiles of every answered burst hold the model's reconstruction
        positions = [position for position, written in enumerate(result.written) if written]
        for index in range(responded):
            address, length = plan[index]
            mb_y, mb_x = divmod(positions[index // 2], columns)
            stored = np.frombuffer(self.store.read(address, (length + 1) * 16), np.uint8)
            planes = result.reconstruction
            if index % 2 == 0:
                wanted = planes["Y"][16 * mb_y:16 * mb_y + 16, 16 * mb_x:16 * mb_x + 16].reshape(-1)
            else:
                wanted = np.concatenate([planes[name][8 * mb_y:8 * mb_y + 8, 8 * mb_x:8 * mb_x + 8].reshape(-1)
                                         for name in ("Cb", "Cr")])
            self.soft_check(np.array_equal(stored, wanted), f"{label}: burst {index} at 0x{address:010x}, answered "
                            "before the reset, does not hold the model's reconstruction")
        self.store.flush()
        self.scoreboard.flush()

        # the model after reset, with the probes
        await self.rec.idle()
        await ClockCycles(dut.clk, 50)
        self.fresh_model()
        fb_bound = 0
        if sent.sof:
            probe_result = self.predict(FrameSpec(0, 0, 0, rows_per_slice=0, records=[sent]))
            assert probe_result.rejected, f"{label}: the model accepts the frame of the probe record"
            fb_bound = probe_result.fb_bound
        else:
            for name, count in self.encoder.discard_leading([sent]).items():
                self.counts[name][0] += count
                self.counts[name][1] += count
        for name in ("LOSS", "AXI_ERR"):
            self.counts[name][0] += 1
            self.counts[name][1] += 1
        strays = [response for cycle, response in self.store.strays if cycle > release]
        self.soft_check(strays == [RESP_SLVERR], f"{label}: write responses {strays} taken as answering no burst")

        # every register at its reset value, but for the probes' events and the probe frame's bound
        for address, value in sorted(regs.RESET_VALUE.items()):
            if address == regs.EVENT or regs.CNT_BASE <= address < regs.CNT_BASE + 4 * regs.NUM_EVENTS:
                continue
            wanted = fb_bound if address == regs.FB_BOUND else value
            seen = await self.read_reg(address)
            self.soft_check(seen == wanted, f"{label}: register 0x{address:03x} reads 0x{seen:08x} after the "
                            f"reset, expected 0x{wanted:08x}")
        self.soft_check(self.encoder.status() == regs.RESET_VALUE[regs.STATUS],
                        f"{label}: the model's STATUS 0x{self.encoder.status():08x} after the probes")
        entries = []
        for bank in range(2):
            for table in range(2):
                for k in range(64):
                    if await self.read_reg(regs.qt_addr(bank, table, k)) != regs.QT_RESET_VALUE:
                        entries.append((bank, table, k))
        self.soft_check(not entries, f"{label}: quantization entries {entries[:4]} not at 1 after the reset")
        await self.check_events()

    async def reset_moment(self, channel, packets_before, total, seed, label):
        """Stall the output and the round's write channel until a falling edge just after a record beat was taken
        finds an output beat and a write transfer waiting, and let traffic run between tries."""
        dut = self.dut
        rng = random.Random(seed)
        name = {"AW": "aw", "W": "w", "B": "b"}[channel]
        stalled = getattr(self.store.ram, f"{name}_channel")
        accepted = -100
        for attempt in range(RESET_ATTEMPTS):
            self.bs.set_backpressure("random", seed=seed + attempt)
            self.store.set_backpressure(**{name: "random"}, seed=seed + attempt)
            await ClockCycles(dut.clk, rng.randint(10, 150))
            self.bs.set_backpressure("stop")
            if channel != "B":
                stalled.clear_pause_generator()
                stalled.pause = True
            for _ in range(rng.randint(20, 400)):
                await RisingEdge(dut.clk)
                if dut.rec_tvalid.value == 1 and dut.rec_tready.value == 1:
                    accepted = cycles_now()
                await FallingEdge(dut.clk)
                waiting = {"AW": dut.axi_awvalid.value == 1 and dut.axi_awready.value == 0,
                           "W": dut.axi_wvalid.value == 1 and dut.axi_wready.value == 0,
                           "B": dut.axi_bvalid.value == 1 and self.store.outstanding > 0}[channel]
                output = dut.bs_tvalid.value == 1 and dut.bs_tready.value == 0
                if waiting and output and cycles_now() - accepted <= RECORD_WINDOW and \
                        len(self.bs.packets) > packets_before:
                    return attempt
            assert len(self.bs.packets) - packets_before < total, f"{label}: the frame ended before records, " \
                f"an output beat and {channel} were in flight together"
        raise AssertionError(f"{label}: no cycle with records taken, an output beat waiting and {channel} pending "
                             f"in {RESET_ATTEMPTS} tries")

    async def reset_sequence(self, sent, before, after, label):
        """Assert rst_ni between edges, hold every port's far side active, reset the frame store, and release.

        Returns the edge before edge 1 and the task that watches the reset.
        """
        dut = self.dut
        dut.rst_n.value = 0
        await ReadOnly()
        high = [name for name in LOW_IN_RESET if value_of(getattr(dut, name)) != 0]
        self.soft_check(not high, f"{label}: {high} not low at once when rst_ni falls")
        watcher = cocotb.start_soon(self.watch_reset(label))

        # the agents have stopped for the reset, so the test drives the far side of every port
        await Timer(100, unit="ps")
        self.apb.restart()
        self.rec.clear()
        self.loss.clear()
        self.store.set_backpressure()
        dut.apb_psel.value = 1
        dut.apb_penable.value = 1
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = regs.STATUS
        dut.apb_pstrb.value = 0
        dut.rec_tdata.value = sent.beats[0]
        dut.rec_tlast.value = int(sent.tlast_index == 0)
        dut.rec_tvalid.value = 1
        dut.loss_frame.value = 0x0123
        dut.loss_slice.value = 2
        dut.loss_header.value = 0
        dut.loss_valid.value = 1
        dut.bs_tready.value = 1
        await ClockCycles(dut.clk, before)

        # the frame store drops the bursts in flight, then a response that answers no burst is offered
        await FallingEdge(dut.clk)
        self.store.reset_slave(True)
        if not after:
            self.store.reset_slave(False)
        dut.axi_awready.value = 1
        dut.axi_wready.value = 1
        dut.axi_bid.value = 0
        dut.axi_bresp.value = RESP_SLVERR
        dut.axi_bvalid.value = 1
        if after:
            await ClockCycles(dut.clk, after)
            await FallingEdge(dut.clk)
            self.store.reset_slave(False)

        # a fresh APB read whose setup phase is edge 1
        dut.apb_penable.value = 0
        dut.rst_n.value = 1
        return cycles_now(), watcher

    async def watch_reset(self, label):
        """No transfer on any port and the listed outputs low at every edge in reset; returns the edge count."""
        dut = self.dut
        edges = 0
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value == 1:
                return edges
            edges += 1
            for port, (valid, ready) in PORT_HANDSHAKES.items():
                far = ready if port in ("bitstream", "AW", "W") else valid
                self.driven_in_reset[port] += value_of(getattr(dut, far)) == 1
                if value_of(getattr(dut, valid)) == 1 and value_of(getattr(dut, ready)) == 1:
                    self.soft_check(False, f"{label}: {port} transfer at edge {edges} of the reset")
            high = [name for name in LOW_IN_RESET if value_of(getattr(dut, name)) != 0]
            self.soft_check(not high, f"{label}: {high} not low at edge {edges} of the reset")

    async def first_transfers(self, release, sent, label):
        """The probes offered from edge 1 complete at edge 259, and nothing transfers before."""
        dut = self.dut
        first = regs.FIRST_TRANSFER_EDGE
        edges = {}
        status = None
        for edge in range(1, first + 40):
            await RisingEdge(dut.clk)
            assert cycles_now() - release == edge
            if edge == 1:
                dut.apb_penable.value = 1
            elif "APB" not in edges and dut.apb_pready.value == 1:
                edges["APB"] = edge
                status = (int(dut.apb_prdata.value), int(dut.apb_pslverr.value))
                dut.apb_psel.value = 0
                dut.apb_penable.value = 0
            for port in ("record", "loss", "B"):
                valid, ready = PORT_HANDSHAKES[port]
                if port not in edges and value_of(getattr(dut, valid)) == 1 and value_of(getattr(dut, ready)) == 1:
                    edges[port] = edge
                    getattr(dut, valid).value = 0
            for port in ("bitstream", "AW", "W"):
                valid, ready = PORT_HANDSHAKES[port]
                if value_of(getattr(dut, valid)) == 1 and value_of(getattr(dut, ready)) == 1:
                    self.soft_check(False, f"{label}: {port} transfer at edge {edge} after the reset")
            if len(edges) == 4:
                break
        self.logger.info(f"{label}: first transfers at edges {edges}")
        for port in ("APB", "record", "loss", "B"):
            self.soft_check(edges.get(port) == first, f"{label}: the {port} transfer offered from edge 1 completes "
                            f"at edge {edges.get(port)}, expected {first}")
        wanted = (regs.RESET_VALUE[regs.STATUS], 0)
        self.soft_check(status == wanted, f"{label}: STATUS read from edge 1 returns (value, PSLVERR) {status}, "
                        f"expected {wanted}")
        if len(sent.beats) > 1:
            self.rec.send_beats([(beat, index == len(sent.beats) - 2) for index, beat in enumerate(sent.beats[1:])])
