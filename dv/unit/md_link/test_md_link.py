"""Link-mode decisions of jv_md with jv_xfm and jv_intra, against the model encoder."""

import copy
import os
import random
import sys
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from jv_tb import record_metric, start_clock_and_reset, start_watchdog

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from jv_model import huffman, link, records  # noqa: E402
from jv_model.encoder import Encoder  # noqa: E402

from loss_ref import LossRef, row_mask  # noqa: E402

SEED = int(os.environ.get("JV_SEED", "1"))

DESC_FIELDS = (("mode", 1), ("chroma", 2), ("adapt_en", 1), ("qbank", 1), ("width", 13),
               ("height", 13), ("mcu_cols", 10), ("mcu_rows", 10), ("rows_per_slice", 10),
               ("budget", 32), ("lambda", 16), ("refresh_w", 8), ("hrange", 8), ("vrange", 8),
               ("frame_num", 16), ("ref_base0", 32), ("ref_base1", 32), ("ref_stride", 24),
               ("ref_chroma", 25), ("valid", 1))
JOB_FIELDS = (("kind", 2), ("slot", 1), ("mcu_x", 10), ("mcu_y", 10), ("first_in_slice", 1),
              ("last_in_row", 1), ("last_in_slice", 1), ("last_in_frame", 1), ("mv_x", 16),
              ("mv_y", 16))
INFO_FIELDS = (("kind", 3), ("slot", 1), ("mcu_y", 10), ("dflt_set", 1), ("first_in_slice", 1),
               ("first_in_row", 1), ("last_in_row", 1), ("last_in_slice", 1), ("last_in_frame", 1),
               ("mb_type", 2), ("mvd_x", 10), ("mvd_y", 10), ("modes", 8))
RECON_FIELDS = (("slot", 1), ("buffer", 1), ("mb_x", 10), ("mb_y", 10), ("last_in_frame", 1))
LOSS_FIELDS = (("frame", 16), ("slice", 9), ("header", 1))
MAP_ROWS = 136
WIDEN_MAX_CYCLES = 16
LOSS_QUEUE = 4
# a report with q reports ahead of it is seen by the region checks 20 (q + 1) cycles after its transfer
LOSS_SETTLE_CYCLES = 20 * (LOSS_QUEUE + 1)

JOB_MCU = 0
JOB_FILL = 1
JOB_ABORT = 2
JOB_DROP = 3
QUIET_IN_RESET = ("job_ready_o", "slot_rd_en_o", "slot_free_o", "len_rd_valid_o", "cs_wr_en_o",
                  "cs_commit_valid_o", "rs_wr_en_o", "rs_commit_valid_o", "verdict_valid_o",
                  "slice_bits_valid_o", "ev_fallback_o", "rcp_rd_en_o", "qcol_rd_en_o")
MCU_CODED, MCU_FALLBACK, MCU_FILL, MCU_ABORT, MCU_DROP = range(5)
# mark inputs of jv_md, in the order of the reference map's mark sources
MARK_PORTS = ("recw_lost_i", "pk_lost_i")
TABLES = (huffman.TABLE_DC_LUMA, huffman.TABLE_AC_LUMA, huffman.TABLE_DC_CHROMA,
          huffman.TABLE_AC_CHROMA, huffman.TABLE_SIDE)
RCP_W = 21
Q_W = 8
COEF_W = 12


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = int(values.get(name, 0)) & ((1 << width) - 1)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def rcp(q):
    return ((1 << 20) + q // 2) // q


def link_desc(width, height, rows_per_slice, budget, weight, range_x, range_y):
    return {"mode": 1, "chroma": 1, "adapt": False, "qbank": 0, "width": width, "height": height,
            "rows_per_slice": rows_per_slice, "budget": budget, "lambda": weight,
            "vrange_horizontal": range_x, "vrange_vertical": range_y}


def desc_word(desc, frame_num):
    columns, rows = (desc["width"] + 15) // 16, (desc["height"] + 15) // 16
    return pack(DESC_FIELDS, {
        "mode": 1, "chroma": 1, "width": desc["width"], "height": desc["height"],
        "mcu_cols": columns, "mcu_rows": rows, "rows_per_slice": desc["rows_per_slice"],
        "budget": desc["budget"], "lambda": desc["lambda"], "hrange": desc["vrange_horizontal"],
        "vrange": desc["vrange_vertical"], "frame_num": frame_num, "valid": 1})


def content(rng, height, width):
    """Planes of stripes, ramps, noise and smooth areas."""
    y, x = np.mgrid[0:height, 0:width]
    luma = 128 + 60 * np.sin(x / 3.0 + rng.uniform(0, 6)) * np.cos(y / 5.0)
    luma[:, :16] = rng.integers(0, 256, (height, 16))
    luma[16:, 16:32] = np.repeat(rng.integers(20, 230, (1, 16)), height - 16, axis=0)
    planes = [luma]
    for _ in range(2):
        cy, cx = np.mgrid[0:height // 2, 0:width // 2]
        planes.append(128 + 40 * np.sin(cx / 4.0 + rng.uniform(0, 6)) + rng.normal(0, 5, cx.shape))
    return {name: np.clip(np.rint(plane), 0, 255).astype(np.uint8)
            for name, plane in zip(link.PLANE_NAMES, planes)}


def rows_word(first, last):
    """A jv_rows_t mark of MB rows first to last."""
    return (1 << 20) | (first << 10) | last


def slice_ends(desc, columns, rows):
    """Position after the last MB of each slice."""
    size = desc["rows_per_slice"] * columns
    return [min(start + size, columns * rows) for start in range(0, columns * rows, size)]


def recon_beats(recon, mb_x, mb_y):
    beats = []
    for part in link.mb_parts(recon, mb_x, mb_y):
        beats.extend(records.pack_samples(part))
    return beats


class Bench:
    """Record slots, length lanes, table reads and the slot sinks around the harness."""

    def __init__(self, dut, qtables, rng):
        self.dut = dut
        self.qtables = qtables
        self.rng = rng
        self.table_set = huffman.DEFAULT_SET
        self.slots = [None, None]
        self.lane_queue = deque([None, None])
        self.rcp_pending = None
        self.qcol_pending = None
        self.slot_pending = None
        self.cs_columns = {0: {}, 1: {}}
        self.cs_busy = [0, 0]
        self.rs_beats = {0: {}, 1: {}}
        self.rs_busy = [0, 0]
        self.cs_next = 0
        self.rs_next = 0
        self.commits = []
        self.recons = []
        self.slice_bits = []
        self.fallback_events = 0
        self.fb_bounds = []
        self.verdicts = []
        self.cycle = 0
        self.commit_cycles = []
        self.checks = []
        self.stall = 0.0

    async def job(self, word):
        dut = self.dut
        dut.job_i.value = word
        dut.job_valid_i.value = 1
        ready = False
        while not ready:
            # ready depends on the job's kind, so it is read once the new job has settled
            await ReadOnly()
            ready = bool(int(dut.job_ready_o.value))
            await FallingEdge(dut.clk_i)
        dut.job_valid_i.value = 0

    def lengths(self, dflt, table, symbol):
        table_set = huffman.DEFAULT_SET if dflt else self.table_set
        return table_set[TABLES[table]].length.get(symbol, 0) if table < len(TABLES) else 0

    def clear(self):
        """State of the agents after a reset of the harness."""
        self.slots = [None, None]
        self.lane_queue = deque([None, None])
        self.rcp_pending = self.qcol_pending = self.slot_pending = None
        self.cs_columns = {0: {}, 1: {}}
        self.rs_beats = {0: {}, 1: {}}
        self.cs_busy = [0, 0]
        self.rs_busy = [0, 0]
        self.cs_next = 0
        self.rs_next = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if not int(dut.rst_ni.value):
                for name in QUIET_IN_RESET:
                    assert not int(getattr(dut, name).value), f"{name} high in reset"
                self.clear()
                continue

            # length lanes, latency 2
            valid = int(dut.len_rd_valid_o.value)
            request = None
            if valid:
                dflt = int(dut.len_rd_dflt_o.value)
                tables = int(dut.len_rd_table_o.value)
                symbols = int(dut.len_rd_symbol_o.value)
                request = [self.lengths((dflt >> i) & 1, (tables >> (3 * i)) & 7, (symbols >> (8 * i)) & 0xFF)
                           if (valid >> i) & 1 else 0 for i in range(4)]
            self.lane_queue.append(request)
            answer = self.lane_queue.popleft()
            word = 0
            for i, length in enumerate(answer or [0, 0, 0, 0]):
                word |= length << (5 * i)
            dut.len_rd_len_i.value = word if answer else self.rng.getrandbits(20)

            # reciprocal and quantization columns, latency 1
            for name, pending in (("rcp", self.rcp_pending), ("qcol", self.qcol_pending)):
                port = dut.rcp_rd_data_i if name == "rcp" else dut.qcol_rd_data_i
                if pending is None:
                    port.value = self.rng.getrandbits(8 * (RCP_W if name == "rcp" else Q_W))
                else:
                    table, column = pending
                    entries = [self.qtables[table][8 * v + column] for v in range(8)]
                    width = RCP_W if name == "rcp" else Q_W
                    values = [rcp(q) for q in entries] if name == "rcp" else entries
                    port.value = sum(value << (width * v) for v, value in enumerate(values))
            self.rcp_pending = ((int(dut.rcp_rd_table_o.value), int(dut.rcp_rd_col_o.value))
                                if int(dut.rcp_rd_en_o.value) else None)
            self.qcol_pending = ((int(dut.qcol_rd_table_o.value), int(dut.qcol_rd_col_o.value))
                                 if int(dut.qcol_rd_en_o.value) else None)

            # record slot reads, latency 1
            if self.slot_pending is None:
                dut.slot_rd_data_i.value = self.rng.getrandbits(128)
            else:
                slot, beat = self.slot_pending
                assert self.slots[slot] is not None, "read of an empty record slot"
                dut.slot_rd_data_i.value = self.slots[slot][1 + beat]
            self.slot_pending = ((int(dut.slot_rd_slot_o.value), int(dut.slot_rd_beat_o.value))
                                 if int(dut.slot_rd_en_o.value) else None)
            if int(dut.slot_free_o.value):
                self.slots[int(dut.slot_free_id_o.value)] = None

            # coefficient slots
            if int(dut.cs_wr_en_o.value):
                slot = int(dut.cs_wr_slot_o.value)
                assert self.cs_busy[slot] == 0, "write into a coefficient slot that is not free"
                block, u = int(dut.cs_wr_block_o.value), int(dut.cs_wr_u_o.value)
                word = int(dut.cs_wr_col_o.value)
                self.cs_columns[slot][(block, u)] = [signed((word >> (COEF_W * v)) & 0xFFF, COEF_W)
                                                     for v in range(8)]
            # ready as driven now is the value that the next edge samples. Like jv_sym, a slot
            # commit is taken whenever the slot next in turn is free, and a dropped MB may wait
            offered = int(dut.cs_commit_valid_o.value)
            drop = offered and unpack(INFO_FIELDS, int(dut.cs_commit_o.value))["kind"] == MCU_DROP
            if offered and not drop:
                cs_ready = int(self.cs_busy[self.cs_next] == 0)
            else:
                cs_ready = int(self.rng.random() >= self.stall)
            dut.cs_commit_ready_i.value = cs_ready
            if offered and cs_ready and drop:
                # a dropped MB has no coefficient slot
                self.commits.append(unpack(INFO_FIELDS, int(dut.cs_commit_o.value)))
                self.commit_cycles.append(self.cycle)
            elif offered and cs_ready:
                info = unpack(INFO_FIELDS, int(dut.cs_commit_o.value))
                slot = info["slot"]
                blocks = []
                for block in range(6):
                    natural = np.zeros(64, dtype=np.int64)
                    for u in range(8):
                        column = self.cs_columns[slot].get((block, u), [None] * 8)
                        for v in range(8):
                            natural[8 * v + u] = -9999 if column[v] is None else column[v]
                    blocks.append(natural)
                info["blocks"] = blocks
                assert slot == self.cs_next, f"coefficient slot {slot} committed out of turn"
                self.cs_next ^= 1
                self.commits.append(info)
                self.commit_cycles.append(self.cycle)
                self.cs_columns[slot] = {}
                self.cs_busy[slot] = self.rng.randint(20, 300)
            self.cs_busy = [max(0, count - 1) for count in self.cs_busy]
            dut.cs_free_i.value = sum(1 << s for s in range(2) if self.cs_busy[s] == 0)

            # reconstruction slots
            if int(dut.rs_wr_en_o.value):
                slot = int(dut.rs_wr_slot_o.value)
                assert self.rs_busy[slot] == 0, "write into a reconstruction slot that is not free"
                self.rs_beats[slot][int(dut.rs_wr_beat_o.value)] = int(dut.rs_wr_data_o.value)
            # like jv_recw, ready while the slot next in turn is free
            rs_ready = int(self.rs_busy[self.rs_next] == 0)
            dut.rs_commit_ready_i.value = rs_ready
            if int(dut.rs_commit_valid_o.value) and rs_ready:
                info = unpack(RECON_FIELDS, int(dut.rs_commit_o.value))
                slot = info["slot"]
                info["beats"] = [self.rs_beats[slot].get(beat) for beat in range(24)]
                assert slot == self.rs_next, f"reconstruction slot {slot} committed out of turn"
                self.rs_next ^= 1
                self.recons.append(info)
                self.rs_beats[slot] = {}
                self.rs_busy[slot] = self.rng.randint(20, 300)
            self.rs_busy = [max(0, count - 1) for count in self.rs_busy]
            dut.rs_free_i.value = sum(1 << s for s in range(2) if self.rs_busy[s] == 0)

            # region checks as the reference map answers them
            refmap = dut.u_md.u_link.u_slice.u_refmap
            if int(refmap.chk_valid_o.value):
                self.checks.append((int(refmap.chk_skip_ok_o.value), int(refmap.chk_inter_ok_o.value)))

            # results
            if int(dut.slice_bits_valid_o.value):
                self.slice_bits.append(int(dut.slice_bits_o.value))
            if int(dut.ev_fallback_o.value):
                self.fallback_events += 1
            if int(dut.fb_bound_valid_o.value):
                self.fb_bounds.append(int(dut.fb_bound_o.value))
            if int(dut.verdict_valid_o.value):
                self.verdicts.append(int(dut.verdict_reject_o.value))

    async def frame(self, desc, frame_num, frame_records, drops=(), abort_after=None, default_from=None,
                    pulses=()):
        """Start a frame, pass its check and issue one job per position.

        A position in drops ends its slice there, as a short record does: it and the rest of its
        slice are issued as JOB_DROP. Slices from default_from on start with huff_dflt_i high.
        pulses holds (job index, port, value), driven for one cycle after that job is taken. With
        abort_after, a JOB_ABORT follows that many jobs, as jv_mbuf issues it after a parity
        error in the frame header.
        """
        dut = self.dut
        columns, rows = (desc["width"] + 15) // 16, (desc["height"] + 15) // 16
        ends = slice_ends(desc, columns, rows)
        dropped = set()
        for position in drops:
            dropped.update(range(position, next(end for end in ends if end > position)))
        await FallingEdge(dut.clk_i)
        dut.desc_i.value = desc_word(desc, frame_num)
        dut.frame_begin_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.frame_begin_i.value = 0
        verdicts = len(self.verdicts)
        while len(self.verdicts) == verdicts:
            await FallingEdge(dut.clk_i)
        if self.verdicts[-1]:
            return False
        next_slot = 0
        for index, record in enumerate(frame_records):
            if index == abort_after:
                await self.job(pack(JOB_FIELDS, {"kind": JOB_ABORT}))
                break
            mb_y, mb_x = divmod(index, columns)
            drop = index in dropped
            if not drop:
                while self.slots[next_slot] is not None:
                    await FallingEdge(dut.clk_i)
                self.slots[next_slot] = record.beats
            mv_x, mv_y = (0, 0) if drop else records.parse_vector(record.beats[0])
            slice_index = mb_y // desc["rows_per_slice"]
            slice_row = mb_y % desc["rows_per_slice"]
            last_row = slice_row == desc["rows_per_slice"] - 1 or mb_y == rows - 1
            first = mb_x == 0 and slice_row == 0
            if first:
                dut.huff_dflt_i.value = int(default_from is not None and slice_index >= default_from)
            elif self.rng.random() < 0.3:
                # only the value at a slice's first job counts
                dut.huff_dflt_i.value = self.rng.getrandbits(1)
            job = pack(JOB_FIELDS, {
                "kind": JOB_DROP if drop else JOB_MCU, "slot": 0 if drop else next_slot,
                "mcu_x": mb_x, "mcu_y": mb_y, "first_in_slice": first,
                "last_in_row": mb_x == columns - 1, "last_in_slice": mb_x == columns - 1 and last_row,
                "last_in_frame": mb_x == columns - 1 and mb_y == rows - 1, "mv_x": mv_x, "mv_y": mv_y})
            await self.job(job)
            if not drop:
                next_slot ^= 1
            for pulse_index, port, value in pulses:
                if pulse_index == index:
                    getattr(dut, port).value = value
                    await FallingEdge(dut.clk_i)
                    getattr(dut, port).value = 0
        while not int(dut.md_idle_o.value) or len(self.recons) < sum(
                info["kind"] not in (MCU_ABORT, MCU_DROP) for info in self.commits):
            await FallingEdge(dut.clk_i)
        # SLICE_BITS follows the last commit by a cycle
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        return True


def check_frame(bench, result, first_commit, first_recon, label, count=None, default_from=None):
    decisions = result.decisions if count is None else result.decisions[:count]
    commits = bench.commits[first_commit:first_commit + len(decisions)]
    recons = bench.recons[first_recon:]
    written = [decision for decision in decisions if not decision.dropped]
    assert len(commits) == len(decisions), f"{label}: {len(commits)} commits for {len(decisions)} MBs"
    assert len(recons) == len(written), f"{label}: {len(recons)} reconstructions for {len(written)} MBs"
    slice_of = {}
    for outcome in result.slices:
        for position in outcome.positions():
            slice_of[position] = outcome
    types = []
    recon_index = 0
    for index, (decision, info) in enumerate(zip(decisions, commits)):
        where = f"{label} MB ({decision.x}, {decision.y})"
        outcome = slice_of[index]
        last = decision.x == result.columns - 1 and decision.y == result.rows - 1
        dflt = int(default_from is not None and outcome.index >= default_from)
        assert (info["first_in_slice"], info["first_in_row"], info["last_in_row"], info["last_in_frame"]) == (
            index == outcome.first, decision.x == 0, decision.x == result.columns - 1, last), f"{where}: flags"
        assert info["last_in_slice"] == (index == outcome.first + outcome.size - 1), f"{where}: last in slice"
        assert info["mcu_y"] == decision.y, f"{where}: row {info['mcu_y']}"
        assert info["dflt_set"] == dflt, f"{where}: dflt_set {info['dflt_set']}, slice set {dflt}"
        if decision.dropped:
            assert info["kind"] == MCU_DROP, f"{where}: kind {info['kind']} for a dropped position"
            continue
        recon = recons[recon_index]
        recon_index += 1
        types.append(decision.mb_type)
        assert info["mb_type"] == decision.mb_type, (
            f"{where}: type {info['mb_type']}, model {decision.mb_type} costs {decision.costs} "
            f"bits {decision.candidate_bits} allowed {decision.allowed} checks "
            f"{(decision.skip_ok, decision.inter_ok)}")
        expected_kind = MCU_FALLBACK if decision.mb_type == link.MB_FALLBACK else MCU_CODED
        assert info["kind"] == expected_kind, f"{where}: kind {info['kind']}, expected {expected_kind}"
        if decision.mb_type == link.MB_INTER:
            assert (signed(info["mvd_x"], 10), signed(info["mvd_y"], 10)) == tuple(decision.mvd), (
                f"{where}: vector difference")
        if decision.mb_type == link.MB_INTRA:
            modes = tuple((info["modes"] >> (2 * b)) & 3 for b in range(4))
            assert modes == tuple(decision.modes), f"{where}: modes {modes}, model {decision.modes}"
        for block in range(6):
            expected = np.asarray(result.quantized[index][block]).reshape(64)
            assert np.array_equal(info["blocks"][block], expected), (
                f"{where} block {block}: coefficients differ\n{info['blocks'][block].reshape(8, 8)}\n"
                f"{expected.reshape(8, 8)}")
        assert (recon["mb_x"], recon["mb_y"]) == (decision.x, decision.y), f"{where}: recon position"
        assert recon["buffer"] == result.ref_buf, f"{where}: reference buffer"
        assert recon["last_in_frame"] == last, f"{where}: last in frame"
        assert recon["beats"] == recon_beats(result.reconstruction, decision.x, decision.y), (
            f"{where}: reconstruction differs")
    return types


class LinkRun:
    """The harness, its agents and the model encoder, one frame at a time."""

    def __init__(self, dut, stall):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.nrng = np.random.default_rng(SEED)
        self.stall = stall
        self.model = Encoder()
        self.reference = None
        self.number = 0
        self.counts = [0, 0, 0, 0]
        self.occupancy_mbs = 0
        self.occupancy_cycles = 0
        self.bench = None
        qtables = [[int(q) for q in self.nrng.integers(2, 12, 64)],
                   [int(q) for q in self.nrng.integers(2, 16, 64)]]
        self.qtables = qtables
        self.banks = [qtables, qtables]

    async def start(self):
        dut = self.dut
        dut.job_valid_i.value = 0
        dut.frame_begin_i.value = 0
        dut.huff_dflt_i.value = 0
        dut.pk_abort_i.value = 0
        dut.recw_lost_i.value = 0
        dut.pk_lost_i.value = 0
        dut.loss_valid_i.value = 0
        dut.loss_i.value = 0
        dut.qt_min_ok_i.value = 1
        dut.cs_commit_ready_i.value = 1
        dut.rs_commit_ready_i.value = 1
        dut.cs_free_i.value = 3
        dut.rs_free_i.value = 3
        dut.qt_dc_i.value = self.qtables[0][0] | (self.qtables[1][0] << 8)
        await start_clock_and_reset(dut)
        start_watchdog(dut.clk_i, 600000)
        self.bench = Bench(dut, self.qtables, self.rng)
        self.bench.stall = self.stall
        cocotb.start_soon(self.bench.run())

    def plan(self, spec, vectors=None):
        """Descriptor and records of a frame, with its drop positions applied for the model.

        vectors, a callable of (mb_x, mb_y), replaces the vectors drawn from the frame's step.
        """
        width, height, rows_per_slice, budget, weight, step, drops = spec[:7]
        nrng = self.nrng
        desc = link_desc(width, height, rows_per_slice, budget, weight, 24, 24)
        source = content(nrng, height, width)
        reference = self.reference
        if reference is not None and reference["Y"].shape != (height, width):
            reference = None
        if reference is not None:
            noise = int(nrng.choice([0, 2, 6, 20])) if len(spec) < 8 else spec[7]
            shifted = {name: np.roll(plane, shift=(step[1] >> (name != "Y"), step[0] >> (name != "Y")),
                                     axis=(0, 1)) for name, plane in reference.items()}
            source = {name: np.clip(shifted[name].astype(np.int64)
                                    + nrng.integers(-noise, noise + 1, shifted[name].shape), 0, 255).astype(np.uint8)
                      for name in link.PLANE_NAMES}
        if reference is not None and vectors is None:
            choices = [(-step[0], -step[1]), (0, 0), (-step[0] + 1, -step[1]), (30, -2)]
            vectors = {(x, y): choices[int(nrng.integers(0, 4))] if len(spec) < 8 else (-step[0], -step[1])
                       for y in range((height + 15) // 16) for x in range((width + 15) // 16)}
        frame_records = link.frame_records(source, self.reference, vectors)
        if budget is None:
            # the smallest budget that the frame-start check accepts
            columns = (width + 15) // 16
            bound = max(link.fallback_bound(self.model.current), link.fallback_bound(huffman.DEFAULT_SET))
            desc["budget"] = link.SLICE_RESERVE + min(rows_per_slice, (height + 15) // 16) * columns * bound
        # a short record ends its slice in the model, and its position is the first drop here
        model_records = [records.short(record, 10) if index in drops else record
                         for index, record in enumerate(frame_records)]
        return desc, frame_records, model_records

    async def code(self, spec, abort_after=None, planned=None, parity_fail=None, default_from=None,
                   marks=(), header_abort_at=None):
        """Code one frame in the harness and the model and compare everything.

        marks are invalid rows (job index, port, first row, last row) reported to the harness by
        jv_recw or jv_pack; the model takes them as lost rows of the frame. header_abort_at pulses
        pk_abort_i after that job, as jv_pack does when the frame header fails parity after the
        frame's last job has been issued.
        """
        dut, bench, number = self.dut, self.bench, self.number
        drops = spec[6]
        desc, frame_records, model_records = planned or self.plan(spec)
        lost_rows = sorted({row for _, _, first, last in marks for row in range(first, last + 1)})
        result = link.encode_frame(self.model, desc, self.banks, model_records, parity_fail=parity_fail,
                                   default_from=default_from, lost_rows=lost_rows)
        bench.table_set = self.model.current
        marks = list(marks)
        for outcome in result.slices:
            if outcome.kind == "parity":
                # a slice cut short by a look-up parity error is marked by jv_pack
                rows = outcome.rows(result.columns)
                marks.append((outcome.first + outcome.size - 1, "pk_lost_i", rows[0], rows[-1]))
        pulses = [(index, port, rows_word(first, last)) for index, port, first, last in marks]
        if header_abort_at is not None:
            pulses.append((header_abort_at, "pk_abort_i", 1))
            self.model.intra_request = True
        first_commit, first_recon = len(bench.commits), len(bench.recons)
        first_check = len(bench.checks)
        slices = len(bench.slice_bits)
        events = bench.fallback_events
        start = bench.cycle
        accepted = await bench.frame(desc, number, frame_records, drops, abort_after, default_from, pulses)
        self.number += 1
        assert accepted != result.rejected, f"frame {number}: verdict differs from the model"
        assert bench.fb_bounds[-1] == result.fb_bound, (
            f"frame {number}: FB_BOUND {bench.fb_bounds[-1]}, model {result.fb_bound}")
        if not accepted:
            return result
        label = f"frame {number}"
        left_map = sum(1 << column for column, available in enumerate(result.left_open) if available)
        assert int(dut.left_map_o.value) == left_map, (
            f"{label}: left_map_o {int(dut.left_map_o.value):#x}, model {left_map:#x}")
        types = check_frame(bench, result, first_commit, first_recon, label, abort_after, default_from)
        decided = [decision for decision in result.decisions[:abort_after] if not decision.dropped]
        expected_checks = [(int(decision.skip_ok), int(decision.inter_ok)) for decision in decided]
        assert bench.checks[first_check:] == expected_checks, (
            f"{label}: region checks {bench.checks[first_check:]}, model {expected_checks}")
        assert int(dut.ref_buf_o.value) == result.ref_buf, f"{label}: REF_BUF"
        if abort_after is not None:
            # the frame ended by a parity error asks for an intra frame next
            abort = bench.commits[first_commit + abort_after:]
            assert [info["kind"] for info in abort] == [MCU_ABORT], f"{label}: abort commit {abort}"
            assert int(dut.intra_req_o.value) == 1, f"{label}: INTRA_REQ after the abort"
            self.model.intra_request = True
            self.reference = None
            return result
        assert bench.slice_bits[slices:] == list(result.slice_bits), (
            f"{label}: SLICE_BITS {bench.slice_bits[slices:]}, model {result.slice_bits}")
        assert bench.fallback_events - events == result.events.get("FALLBACK", 0), f"{label}: FALLBACK events"
        assert int(dut.intra_req_o.value) == int(self.model.intra_request), f"{label}: INTRA_REQ"
        for mb_type in types:
            self.counts[mb_type] += 1
        # occupancy from commit to commit, over frames without dropped MBs
        commit_cycles = bench.commit_cycles[first_commit:]
        if not drops:
            self.occupancy_mbs += len(commit_cycles) - 1
            self.occupancy_cycles += commit_cycles[-1] - commit_cycles[0]
        dut._log.info("%s: %s types %s, %d cycles", label, "intra" if result.intra_frame else "inter",
                      types, bench.cycle - start)
        self.reference = result.reconstruction
        return result

    @property
    def occupancy(self):
        return self.occupancy_cycles / max(self.occupancy_mbs, 1)


@cocotb.test()
async def test_link_frames(dut):
    """An intra frame and predicted frames, every decision, coefficient and reconstruction checked."""
    run = LinkRun(dut, stall=0.0)
    await run.start()
    for spec in [
        (64, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()),
        (64, 32, 2, 0xFFFFFFFF, 40, (2, 1), ()),
        (64, 48, 3, 0xFFFFFFFF, 400, (-3, 2), ()),
        (64, 32, 1, 0xFFFFFFFF, 400, (1, -2), (2, 5)),
    ]:
        await run.code(spec)
    dut._log.info("types skip %d inter %d intra %d fallback %d", *run.counts)
    assert run.counts[link.MB_INTRA] > 0 and run.counts[link.MB_INTER] > 0, (
        f"the frames exercise too few types: {run.counts}")
    met = record_metric("md_link_cycles_per_mb", round(run.occupancy, 1), "cycles", 400, "<=")
    assert met, f"{run.occupancy:.1f} cycles per MB"


@cocotb.test()
async def test_link_guard(dut):
    """Budgets that force fallbacks and bar costly candidates, with slot backpressure."""
    run = LinkRun(dut, stall=0.3)
    await run.start()
    for spec in [
        (48, 32, 1, 2400, 16, (0, 0), ()),
        (48, 32, 2, 3000, 16, (1, 1), (1,)),
        (48, 32, 1, 100, 16, (0, 0), ()),
        (48, 32, 2, None, 16, (2, 0), ()),
        (48, 32, 1, None, 16, (0, 1), (0,)),
    ]:
        await run.code(spec)
    dut._log.info("types skip %d inter %d intra %d fallback %d", *run.counts)
    assert run.counts[link.MB_FALLBACK] > 0 and run.counts[link.MB_SKIP] > 0, (
        f"the budgets exercise too few types: {run.counts}")


@cocotb.test()
async def test_link_abort(dut):
    """A frame ended by JOB_ABORT commits the abort and makes the next frame intra."""
    run = LinkRun(dut, stall=0.1)
    await run.start()
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (1, 0), ()), abort_after=4)
    result = await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    assert result.intra_frame, "the model does not code the frame after the abort as intra"
    await run.code((48, 32, 2, 0xFFFFFFFF, 40, (1, 1), ()))


@cocotb.test()
async def test_link_reset(dut):
    """Reset in the middle of a frame, then frames from the reset state."""
    run = LinkRun(dut, stall=0.1)
    await run.start()
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    desc, frame_records, _ = run.plan((48, 32, 1, 0xFFFFFFFF, 40, (1, 0), ()))
    task = cocotb.start_soon(run.bench.frame(desc, run.number, frame_records))
    await ClockCycles(dut.clk_i, 700 + run.rng.randrange(300))
    task.cancel()
    dut.job_valid_i.value = 0
    dut.frame_begin_i.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    run.model = Encoder()
    run.reference = None
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    await run.code((48, 32, 2, 0xFFFFFFFF, 40, (2, 1), ()))
    assert int(dut.intra_req_o.value) == 0, "INTRA_REQ after two accepted frames"


@cocotb.test()
async def test_link_random(dut):
    """Random sizes, weights, vectors and budgets, so that candidates meet in close costs."""
    run = LinkRun(dut, stall=0.2)
    await run.start()
    rng = random.Random(SEED + 7)
    width, height = 80, 48
    for _ in range(6):
        weight = rng.choice([0, 1, 8, 40, 200, 1000, 5000])
        step = (rng.randint(-4, 4), rng.randint(-4, 4))
        rows_per_slice = rng.choice([1, 2, 3])
        budget = rng.choice([0xFFFFFFFF, None, 4000, 9000])
        await run.code((width, height, rows_per_slice, budget, weight, step, ()))
    dut._log.info("types skip %d inter %d intra %d fallback %d", *run.counts)
    assert min(run.counts) > 0, f"the random frames miss a type: {run.counts}"


@cocotb.test()
async def test_link_close(dut):
    """Weights set from the model so that two candidates of an MB cost the same or one apart."""
    run = LinkRun(dut, stall=0.0)
    await run.start()
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    # a still picture predicted with a zero vector, where skip and inter tie at a weight of 0
    result = await run.code((48, 32, 1, 0xFFFFFFFF, 0, (0, 0), (), 0))
    ties = sum(decision.costs.get(link.MB_SKIP) == decision.costs.get(link.MB_INTER) for decision in result.decisions)
    assert ties > 0, "no skip and inter tie in the still frame"
    margins = 0
    for offset in (0, 1, 0, 1):
        spec = (48, 32, 1, 0xFFFFFFFF, 0, (2, -1), (), 4)
        planned = run.plan(spec)
        probe = copy.deepcopy(run.model).encode_frame(planned[0], run.banks, planned[2])
        weight = None
        for decision in probe.decisions:
            costs, bits = decision.costs, decision.candidate_bits
            if link.MB_INTER in costs and link.MB_INTRA in costs and bits[link.MB_INTER] != bits[link.MB_INTRA]:
                # 16 D + w b equal for both at w = 16 dD / -db, with w = 0 in the probe
                numerator = costs[link.MB_INTRA] - costs[link.MB_INTER]
                denominator = bits[link.MB_INTER] - bits[link.MB_INTRA]
                if denominator and 0 < numerator // denominator + offset < 0x10000:
                    weight = numerator // denominator + offset
                    break
        if weight is None:
            continue
        planned[0]["lambda"] = weight
        await run.code(spec, planned=planned)
        margins += 1
    assert margins > 0, "no MB with inter and intra at a reachable weight"
    # a budget that admits the cheapest candidate of the first MB with no bit to spare
    spec = (48, 32, 1, 0xFFFFFFFF, 40, (1, 1), (), 4)
    planned = run.plan(spec)
    probe = copy.deepcopy(run.model).encode_frame(planned[0], run.banks, planned[2])
    first = probe.decisions[0]
    columns = 3
    assert first.bits >= probe.fb_current, "the first MB is cheaper than a fallback"
    planned[0]["budget"] = link.SLICE_RESERVE + first.bits + (columns - 1) * probe.fb_current
    result = await run.code(spec, planned=planned)
    assert result.decisions[0].mb_type == first.mb_type and not result.decisions[0].forced, (
        "the exact budget changed the model's first decision")


EDGE_VECTORS = ((0, -40), (0, 40), (-40, 0), (40, 0), (-40, -40), (40, 40), (0, -17), (0, 17),
                (0, -16), (0, 15), (3, 1), (0, 0), (0, -1), (-3, 16))


def count_checks(result):
    """MBs whose skip or inter candidate the region check removed, inter only where in range."""
    skip = sum(not decision.dropped and not decision.skip_ok for decision in result.decisions)
    inter = sum(not decision.dropped and not decision.inter_ok and link.MB_INTER not in decision.costs
                and abs(decision.mv[0]) <= 255 and abs(decision.mv[1]) <= 255 for decision in result.decisions)
    return skip, inter


@cocotb.test()
async def test_link_region(dut):
    """Region checks of vectors past every edge, rows made invalid by marks and drops, the map rebuilt at each start."""
    run = LinkRun(dut, stall=0.1)
    await run.start()
    spec = (48, 64, 1, 0xFFFFFFFF, 40, (0, 0), ())
    await run.code(spec)
    removed = [0, 0]
    for frame, (drops, marks) in enumerate([
        # rows 1 and 3 marked by write errors and a parity error, rows 1 to 2 in one mark
        ((), ((2, "recw_lost_i", 1, 1), (7, "pk_lost_i", 3, 3), (9, "recw_lost_i", 1, 2))),
        # slice 2 emitted empty, its row marked by jv_md itself
        ((6,), ((0, "recw_lost_i", 0, 0),)),
        ((), ()),
        ((4,), ((11, "pk_lost_i", 0, 3),)),
        ((), ()),
    ]):
        def vectors(x, y, offset=frame):
            return EDGE_VECTORS[(x + 3 * y + 5 * offset) % len(EDGE_VECTORS)]
        planned = run.plan((48, 64, 1, 0xFFFFFFFF, 40, (0, 0), drops, 0), vectors)
        planned[0]["vrange_horizontal"] = planned[0]["vrange_vertical"] = 255
        result = await run.code((48, 64, 1, 0xFFFFFFFF, 40, (0, 0), drops), planned=planned, marks=marks)
        skip, inter = count_checks(result)
        removed[0] += skip
        removed[1] += inter
        if frame == 2:
            # a rejected link frame changes neither the map nor the pending rows
            rejected = await run.code((48, 64, 1, 100, 40, (0, 0), ()))
            assert rejected.rejected, "the frame with a budget of 100 was accepted"
    dut._log.info("region checks removed skip %d times and inter %d times", *removed)
    assert removed[0] > 0 and removed[1] > 0, f"the marks removed too few candidates: {removed}"


@cocotb.test()
async def test_link_drops(dut):
    """Dropped positions pass at one per cycle, empty slices, and a frame whose last MB is dropped."""
    run = LinkRun(dut, stall=0.0)
    await run.start()
    await run.code((64, 48, 3, 0xFFFFFFFF, 40, (0, 0), ()))
    bench = run.bench
    first = len(bench.commits)
    await run.code((64, 48, 3, 0xFFFFFFFF, 40, (1, 0), (1,)))
    drop_cycles = [cycle for info, cycle in zip(bench.commits[first:], bench.commit_cycles[first:])
                   if info["kind"] == MCU_DROP]
    assert len(drop_cycles) == 11, f"{len(drop_cycles)} dropped MBs"
    gaps = [later - earlier for earlier, later in zip(drop_cycles, drop_cycles[1:])]
    met = record_metric("md_link_cycles_per_drop", max(gaps), "cycles", 1, "<=")
    assert met, f"dropped MBs pass {gaps} cycles apart"
    # the last slice empty, so the frame ends on a dropped MB
    await run.code((64, 48, 1, 0xFFFFFFFF, 40, (0, 1), (8,)))
    assert bench.commits[-1]["kind"] == MCU_DROP and bench.commits[-1]["last_in_frame"], "frame end"
    # every slice empty, then slices ended early under backpressure
    await run.code((64, 48, 1, 0xFFFFFFFF, 40, (0, 0), (0, 4, 8)))
    run.stall = run.bench.stall = 0.3
    await run.code((64, 48, 2, None, 40, (1, 1), (2, 9)))
    await run.code((64, 48, 2, 0xFFFFFFFF, 40, (1, 0), ()))


@cocotb.test()
async def test_link_slice_set(dut):
    """Slices from a parity error on take the default set for their lengths, F and dflt_set."""
    run = LinkRun(dut, stall=0.1)
    await run.start()
    # two frames that build a set and install it
    for budget in (0xFFFFFFFF, 0xFFFFFFFF):
        planned = run.plan((48, 48, 1, budget, 40, (0, 0), ()))
        planned[0]["adapt"] = True
        await run.code((48, 48, 1, budget, 40, (0, 0), ()), planned=planned)
    assert run.model.current.name != "default", "no built set is current"
    # a look-up of the first MB's type fails, slices 1 on use the default set, slice 2 is empty
    spec = (48, 48, 1, None, 40, (1, 0), (6,))
    planned = run.plan(spec)
    probe = copy.deepcopy(run.model).encode_frame(planned[0], run.banks, planned[2])
    failing = (huffman.TABLE_SIDE, probe.decisions[0].mb_type)
    result = await run.code(spec, planned=planned, parity_fail=failing, default_from=1)
    assert [outcome.kind for outcome in result.slices] == ["parity", "whole", "empty"], (
        f"slices {[outcome.kind for outcome in result.slices]}")
    assert [decision.table_set for decision in result.decisions[3:6]] == ["default"] * 3
    # the default set is current from the next frame on
    await run.code((48, 48, 1, None, 40, (0, 1), ()))


@cocotb.test()
async def test_link_header_abort(dut):
    """A parity error in the frame header after the frame's last job asks for an intra frame."""
    run = LinkRun(dut, stall=0.1)
    await run.start()
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    await run.code((48, 32, 1, 0xFFFFFFFF, 40, (1, 0), ()), header_abort_at=5)
    assert int(dut.intra_req_o.value) == 1, "INTRA_REQ after the header parity error"
    result = await run.code((48, 32, 1, 0xFFFFFFFF, 40, (0, 0), ()))
    assert result.intra_frame, "the frame after the header parity error is not intra"
    assert int(dut.intra_req_o.value) == 0, "INTRA_REQ after the intra frame"


class LossAgent:
    """Drives the loss-report port of jv_md and counts its events."""

    def __init__(self, dut):
        self.dut = dut
        self.errors = 0
        self.intras = 0
        self.refused = 0
        self.refmap = dut.u_md.u_link.u_slice.u_refmap
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                assert not int(dut.loss_ready_o.value), "loss_ready_o high in reset"
                continue
            self.errors += int(dut.ev_loss_err_o.value)
            self.intras += int(dut.ev_loss_intra_o.value)

    async def send(self, frame, index, header):
        """Offer one report from a falling edge until an edge transfers it."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.loss_i.value = pack(LOSS_FIELDS, {"frame": frame & 0xFFFF, "slice": index, "header": header})
        dut.loss_valid_i.value = 1
        while True:
            await ReadOnly()
            ready = int(dut.loss_ready_o.value)
            await FallingEdge(dut.clk_i)
            if ready:
                break
            self.refused += 1
        dut.loss_valid_i.value = 0

    async def settle(self):
        """Cycles from the transfer until the queue is empty and the last report applied."""
        dut = self.dut
        cycles = 0
        while int(dut.loss_pending_o.value):
            assert cycles < LOSS_SETTLE_CYCLES, f"loss_pending_o still high {cycles} cycles after the last transfer"
            cycles += 1
            await FallingEdge(dut.clk_i)
        # a frame may begin two cycles after a cycle with loss_busy_o low, as behind jv_mbuf
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        return cycles

    def state(self):
        return (int(self.refmap.map_q.value), int(self.refmap.pending_q.value), int(self.dut.intra_req_o.value),
                int(self.dut.lost_hdr_o.value))


def expect_outcomes(state, outcomes):
    """Map, pending rows, intra request and lost-header rule after the outcomes, in order."""
    live, pending, intra, lost = state
    for outcome in outcomes:
        if outcome.clear_all:
            live = 0
        elif outcome.clear is not None:
            live &= ~row_mask(outcome.clear)
        if outcome.mark is not None:
            pending |= row_mask(outcome.mark)
        intra |= outcome.intra
        lost |= outcome.lost_header
    return live & ((1 << MAP_ROWS) - 1), pending, intra, lost


async def apply_reports(agent, ref, reports, label):
    """Send reports one at a time and compare each outcome with the reference."""
    widening = {}
    for frame, index, header in reports:
        outcome = ref.place(frame, index, header)
        before = agent.state()
        errors, intras = agent.errors, agent.intras
        await agent.send(frame, index, header)
        cycles = await agent.settle()
        after = agent.state()
        expected = expect_outcomes(before, [outcome])
        name = f"{label}: report ({frame}, {index}, {header}), {outcome.kind}"
        assert after == expected, f"{name}: map, pending, INTRA_REQ, LOST_HDR {after}, expected {expected}"
        assert agent.errors - errors == int(outcome.error), f"{name}: LOSS_ERR events"
        assert agent.intras - intras == int(outcome.intra), f"{name}: LOSS_INTRA events"
        assert cycles <= WIDEN_MAX_CYCLES, f"{name}: applied {cycles} cycles after its transfer"
        widening[outcome.kind] = max(widening.get(outcome.kind, 0), cycles)
    return widening


@cocotb.test()
async def test_link_loss(dut):
    """Loss reports placed and widened against the frame history, one at a time and queued."""
    run = LinkRun(dut, stall=0.0)
    await run.start()
    agent = LossAgent(dut)
    ref = LossRef()
    bench = run.bench

    # no link frame has been accepted since reset, so no rule or resend stands
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert int(dut.resend_o.value) == 0 and int(dut.lost_hdr_o.value) == 0, "RESEND or LOST_HDR out of reset"

    # an empty history takes no action
    widening = await apply_reports(agent, ref, [(0, 0, 0), (0, 0, 1)], "empty history")

    # frames with different slice rows and vertical ranges, one rejected
    width, height = 48, 128
    rows = (height + 15) // 16
    for rows_per_slice, vrange, budget in [(2, 24, 0xFFFFFFFF), (1, 24, 0xFFFFFFFF), (1, 24, 100),
                                           (3, 40, 0xFFFFFFFF), (2, 16, 0xFFFFFFFF), (1, 8, 0xFFFFFFFF)]:
        spec = (width, height, rows_per_slice, budget, 40, (0, 0), ())
        planned = run.plan(spec)
        planned[0]["vrange_vertical"] = vrange
        number = run.number
        result = await run.code(spec, planned=planned)
        ref.frame(number, not result.rejected, rows, rows_per_slice, vrange, result.intra_frame)

    # a report transferred in the cycle before frame_begin_i, the frame-start cycle of the block,
    # is taken after the verdict, so it names the new frame as the current one
    spec = (width, height, 2, 0xFFFFFFFF, 40, (0, 0), ())
    planned = run.plan(spec)
    number = run.number
    before = agent.state()
    await FallingEdge(dut.clk_i)
    dut.loss_i.value = pack(LOSS_FIELDS, {"frame": number, "slice": 1, "header": 0})
    dut.loss_valid_i.value = 1
    task = cocotb.start_soon(run.code(spec, planned=planned))
    await ReadOnly()
    assert int(dut.loss_ready_o.value), "the queue refused the start-cycle report"
    await FallingEdge(dut.clk_i)
    dut.loss_valid_i.value = 0
    await ReadOnly()
    assert int(dut.frame_begin_i.value), "the frame did not begin in the cycle after the report"
    await task
    result = task.result()
    ref.frame(number, True, rows, 2, 24, result.intra_frame)
    outcome = ref.place(number, 1, 0)
    assert outcome.kind == "slice current", f"reference placed the start-cycle report as {outcome.kind}"
    assert int(dut.loss_pending_o.value) == 0, "the start-cycle report is still pending after the frame"
    assert agent.errors == 0, "the start-cycle report raised LOSS_ERR"
    assert agent.state() == expect_outcomes(before, [outcome]), "the start-cycle report's rows"

    # every distance in the history, a rejected frame, a frame not yet started, a slice past the frame
    current = number
    reports = [(current, 3, 0), (current - 1, 7, 0), (current - 2, 2, 0), (current - 3, 0, 0),
               (current - 3, 2, 0), (current - 5, 7, 0), (current - 5, 0, 0), (current - 4, 0, 0),
               (current + 1, 0, 0), (current + 20000, 1, 1), (current, 4, 0), (current - 1, 8, 0)]
    widening.update(await apply_reports(agent, ref, reports, "history"))

    # reports at full rate fill the queue, and are applied in order
    burst = [(current - 1, 2, 0), (current + 3, 0, 0), (current - 3, 1, 0), (current, 0, 0),
             (current - 2, 5, 0), (current - 5, 6, 0), (current - 4, 3, 0)]
    before = agent.state()
    errors = agent.errors
    outcomes = [ref.place(*report) for report in burst]
    for report in burst:
        await agent.send(*report)
    await agent.settle()
    assert agent.refused > 0, "the burst never found the queue full"
    assert agent.state() == expect_outcomes(before, outcomes), "map and pending rows after the burst"
    assert agent.errors - errors == sum(outcome.error for outcome in outcomes), "LOSS_ERR events of the burst"

    # a slice report older than the history, then a lost header of an earlier frame
    widening.update(await apply_reports(agent, ref, [(current - 6, 2, 0), (current - 1, 0, 1)], "older"))
    assert int(dut.intra_req_o.value) == 1 and int(dut.lost_hdr_o.value) == 1, "INTRA_REQ and LOST_HDR"

    # a rejected frame leaves the rule in force
    number = run.number
    result = await run.code((width, height, 2, 100, 40, (0, 0), ()))
    assert result.rejected, "the frame with a budget of 100 was accepted"
    ref.frame(number, False)
    assert int(dut.lost_hdr_o.value) == 1, "LOST_HDR after a rejected frame"

    # the next link frame is intra, its slices take the default set and its header resends the set
    number = run.number
    run.number += 1
    desc, frame_records, _ = run.plan((width, height, 2, 0xFFFFFFFF, 40, (0, 0), ()))
    _, pending, _, _ = agent.state()
    first = len(bench.commits)
    assert await bench.frame(desc, number, frame_records), "the frame after the lost header was rejected"
    ref.frame(number, True, rows, 2, 24, True)
    assert int(dut.resend_o.value) == 1 and int(dut.lost_hdr_o.value) == 0, "RESEND and LOST_HDR after the frame"
    assert int(dut.intra_req_o.value) == 0, "INTRA_REQ after the intra frame"
    assert not any(info["dflt_set"] for info in bench.commits[first:]), (
        "a slice of the frame that ended the lost-header rule took the default set")
    live, pending_now, _, _ = agent.state()
    assert live == ~pending & ((1 << MAP_ROWS) - 1) and pending_now == 0, "map rebuilt from the reports' rows"

    # reports on frames before the intra frame mark nothing, a lost header there still applies the rule
    widening.update(await apply_reports(agent, ref, [(current, 1, 0), (current - 1, 0, 1), (current - 5, 0, 1)],
                                        "before intra"))
    assert int(dut.intra_req_o.value) == 0 and int(dut.lost_hdr_o.value) == 1, "INTRA_REQ and LOST_HDR"
    number = run.number
    run.number += 1
    desc, frame_records, _ = run.plan((width, height, 2, 0xFFFFFFFF, 40, (0, 0), ()))
    first = len(bench.commits)
    assert await bench.frame(desc, number, frame_records), "the frame after the rule was rejected"
    assert int(dut.resend_o.value) == 1 and int(dut.lost_hdr_o.value) == 0, "RESEND and LOST_HDR"
    assert not any(info["dflt_set"] for info in bench.commits[first:]), "the frame that ended the rule"

    # a lost header reported right after a verdict puts every slice of that frame on the default set
    number = run.number
    run.number += 1
    desc, frame_records, _ = run.plan((width, height, 2, 0xFFFFFFFF, 40, (0, 0), ()))
    first = len(bench.commits)
    verdicts = len(bench.verdicts)
    task = cocotb.start_soon(bench.frame(desc, number, frame_records))
    while len(bench.verdicts) == verdicts:
        await FallingEdge(dut.clk_i)
    await agent.send(current, 0, 1)
    assert await task, "the last frame was rejected"
    assert int(dut.resend_o.value) == 0 and int(dut.lost_hdr_o.value) == 1, "RESEND and LOST_HDR"
    assert all(info["dflt_set"] for info in bench.commits[first:]), (
        "a slice begun under the lost-header rule took the current set")

    for kind, cycles in sorted(widening.items()):
        dut._log.info("%s: applied %d cycles after its transfer", kind, cycles)
    longest = max(widening.values())
    met = record_metric("md_link_loss_cycles", longest, "cycles", WIDEN_MAX_CYCLES, "<=")
    assert met, f"a report took {longest} cycles"
