import os
import random
import subprocess
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import pack_ref as ref
from jv_tb import record_metric, start_watchdog

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from jv_model.huffman import ANNEX_K_BITS, ANNEX_K_HUFFVAL  # noqa: E402

SEED = int(os.environ.get("JV_SEED", "1"))
BUILD = Path(os.environ.get("JV_METRICS", "metrics.jsonl")).resolve().parent

SYM_FIELDS = (("kind", 2), ("table", 3), ("symbol", 8), ("extra", 16), ("extra_len", 5),
              ("mcu_last", 1), ("slice_last", 1), ("frame_last", 1))
DESC_FIELDS = (("mode", 1), ("chroma", 2), ("adapt_en", 1), ("qbank", 1), ("width", 13),
               ("height", 13), ("mcu_cols", 10), ("mcu_rows", 10), ("rows_per_slice", 10),
               ("budget", 32), ("lambda", 16), ("refresh_w", 8), ("hrange", 8), ("vrange", 8),
               ("frame_num", 16), ("ref_base0", 32), ("ref_base1", 32), ("ref_stride", 24),
               ("ref_chroma", 25), ("valid", 1))
SYM_BITS = sum(width for _, width in SYM_FIELDS)
DESC_BITS = sum(width for _, width in DESC_FIELDS)

# cycles from the last header byte or symbol to the output, with margin
DRAIN = 64

# MB columns of the widest frame, one left map bit each
MAX_MB_COLS = 256

MODE_JPEG = 0
MODE_LINK = 1


def pack_fields(fields, values, rng=None):
    word = 0
    for name, width in fields:
        value = values.get(name)
        if value is None:
            value = rng.getrandbits(width) if rng else 0
        assert 0 <= int(value) < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | int(value)
    return word


def annex_k_set():
    order = (ref.TABLE_DC_LUMA, ref.TABLE_AC_LUMA, ref.TABLE_DC_CHROMA, ref.TABLE_AC_CHROMA)
    return ref.TableSet([(ANNEX_K_BITS[t], ANNEX_K_HUFFVAL[t]) for t in order])


def random_set(rng, full=False):
    tables = []
    for table in range(4):
        alphabet = ref.ALPHABETS[table]
        count = len(alphabet) if full or rng.random() < 0.5 else None
        tables.append(ref.random_table(rng, alphabet, count))
    return ref.TableSet(tables)


def random_qt(rng):
    return [[rng.randint(1, 255) for _ in range(64)] for _ in range(2)]


def link_default_set():
    base = annex_k_set()
    return ref.LinkTableSet(base.tables, ref.default_side_table())


def link_random_set(rng):
    base = random_set(rng, full=True)
    return ref.LinkTableSet(base.tables, ref.random_table(rng, ref.SIDE_ALPHABET, len(ref.SIDE_ALPHABET)))


def check_stream_structure(data):
    """Marker-level parse of a complete file: header segments, then scan data with RSTn in order and EOI."""
    assert data[:2] == b"\xFF\xD8", "no SOI"
    position = 2
    seen = []
    while True:
        assert data[position] == 0xFF, f"segment at {position} does not start with a marker"
        marker = data[position + 1]
        length = int.from_bytes(data[position + 2:position + 4], "big")
        seen.append(marker)
        position += 2 + length
        if marker == 0xDA:
            break
    assert seen == [0xDB, 0xC4, 0xC0, 0xDD, 0xDA], f"segment order {[hex(m) for m in seen]}"
    restart = 0
    while position < len(data):
        if data[position] != 0xFF:
            position += 1
            continue
        follower = data[position + 1]
        if follower == 0x00:
            position += 2
        elif 0xD0 <= follower <= 0xD7:
            assert follower == 0xD0 + restart % 8, f"RST{follower - 0xD0} where RST{restart % 8} is due"
            restart += 1
            position += 2
        elif follower == 0xD9:
            assert position + 2 == len(data), "EOI before the end of the stream"
            return restart
        else:
            raise AssertionError(f"marker FF {follower:02X} inside scan data at {position}")
    raise AssertionError("no EOI")


class Frame:
    """One frame as the neighbours of jv_pack would present it."""

    def __init__(self, number, chroma, width, height, table_set, qt, symbols, reject=False,
                 abort_lookup=None, abort_tail=0, abort_delay=0, link=False, rows_per_slice=1,
                 set_id=0, set_changed=False, header_abort=None, default_set=None, resend=None, left_open=None):
        self.link = link
        # per MB column, whether the left map marks it as having its left samples
        self.left_flags = left_open
        self.default_set = default_set
        self.rows_per_slice = rows_per_slice
        self.set_id = set_id
        self.set_changed = set_changed
        self.header_abort = header_abort
        # cycles from the verdict to the rise of resend_i, None for no resend
        self.resend = resend
        # decided by the bench from the carried state when the frame starts
        self.carry = None
        self.number = number
        self.chroma = chroma
        self.width = width
        self.height = height
        self.table_set = table_set
        self.qt = qt
        self.symbols = symbols
        self.reject = reject
        self.abort_lookup = abort_lookup
        self.abort_tail = abort_tail
        self.abort_delay = abort_delay

    def abort_position(self):
        if self.abort_lookup is None:
            return None
        codes = [i for i, sym in enumerate(self.symbols) if sym.kind == ref.SK_CODE]
        return codes[self.abort_lookup]

    def expected(self):
        if self.link:
            return self.expected_link()
        header = ref.header_bytes(self.chroma, self.width, self.height, self.qt, self.table_set)
        result = ref.pack_frame(self.symbols, self.table_set, self.number, self.abort_position())
        packets = [(ref.tuser(ref.PKT_HEADER, self.number, 0), header)] + result.packets
        return packets, result

    def expected_link(self):
        lengths = self.table_set.lengths() if self.carry else None
        header = ref.link_header_bytes(self.number, self.width, self.height, self.rows_per_slice, self.qt,
                                       self.set_id, lengths, self.left_open())
        packets = [(ref.tuser(ref.PKT_LINK_HEADER, self.number, 0), header)]
        if self.header_abort is not None:
            result = ref.FrameResult()
            result.aborted = True
            return packets, result
        result = ref.pack_link_frame(self.symbols, self.table_set, self.default_set, self.number, self.set_id)
        return packets + result.packets, result

    def left_open(self):
        if self.left_flags is None:
            return [column > 0 for column in range(ref.mcu_columns(self.chroma, self.width))]
        return self.left_flags

    def left_map_value(self):
        """left_map_i as jv_md drives it, bit x for MB column x."""
        return sum(1 << column for column, available in enumerate(self.left_open()) if available)

    def header_lookups(self):
        return len(ref.LENGTH_ORDER) if self.link and self.carry else 0


class PackBench:
    """Cycle-stepped driver and monitor with stand-ins for jv_huff, jv_regs' QT port and the neighbours."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.frame = None
        self.table_set = annex_k_set()
        self.qt = random_qt(rng)
        self.gap = 0.0
        self.ready_p = 1.0
        self.begin_now = False
        self.verdict_now = None
        self.changed_now = False
        self.resend_now = False
        self.map_now = 0
        self.set_id = 0
        self.carried = False
        self.reset_pipes()

    def reset_pipes(self):
        self.lk_pipe = deque([None, None])
        self.qt_pipe = deque([None])
        self.dht_pipe = deque([None, None])
        self.queue = deque()
        self.current = None
        self.lookups = 0
        self.perr_lookup = None
        self.partial = []
        self.partial_tuser = None
        self.packets = []
        self.beats_out = 0
        self.held_beat = None
        self.events = {"abort": [], "parity": [], "frame_done": [], "ev_frame_done": [],
                       "hdr_done_rise": [], "mcu_done": [], "slice_bytes": [], "accept": [],
                       "term_accept": [], "last_beat": [], "lost": [], "qt_reads": 0, "dht_reads": 0,
                       "mcus_sent": 0}
        self.hdr_done_prev = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        self.drive_idle()
        await ClockCycles(dut.clk_i, 3)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        rng = self.rng
        dut.frame_begin_i.value = 0
        dut.verdict_valid_i.value = 0
        dut.verdict_reject_i.value = rng.getrandbits(1)
        dut.sym_valid_i.value = 0
        dut.sym_i.value = rng.getrandbits(SYM_BITS)
        dut.sym_row_i.value = rng.getrandbits(10)
        dut.sym_dflt_i.value = rng.getrandbits(1)
        dut.lk_code_i.value = rng.getrandbits(16)
        dut.lk_len_i.value = rng.getrandbits(5)
        dut.lk_perr_i.value = 0
        dut.dht_rd_data_i.value = rng.getrandbits(8)
        dut.dht_count_i.value = rng.getrandbits(32)
        dut.qt_rd_data_i.value = rng.getrandbits(8)
        dut.bs_tready_i.value = 0
        dut.desc_i.value = rng.getrandbits(DESC_BITS)
        dut.set_id_i.value = rng.getrandbits(8)
        dut.set_changed_i.value = 0
        dut.resend_i.value = 0
        dut.left_map_i.value = rng.getrandbits(MAX_MB_COLS)

    def stale_map(self):
        """Any map other than the frame's, as left_map_i holds before the verdict."""
        self.map_now = self.rng.getrandbits(MAX_MB_COLS)

    def set_frame(self, frame):
        self.frame = frame
        self.table_set = frame.table_set
        self.qt = frame.qt
        columns = ref.mcu_columns(frame.chroma, frame.width)
        desc = {"mode": MODE_LINK if frame.link else MODE_JPEG, "chroma": frame.chroma, "width": frame.width,
                "height": frame.height, "mcu_cols": columns, "mcu_rows": ref.mcu_rows(frame.chroma, frame.height),
                "rows_per_slice": frame.rows_per_slice, "frame_num": frame.number, "valid": 1}
        self.dut.desc_i.value = pack_fields(DESC_FIELDS, desc, self.rng)
        counts = sum(self.table_set.count(t) << (8 * t) for t in range(4))
        self.dut.dht_count_i.value = counts

    # one clock cycle: drive, sample at the end of the cycle, advance
    async def step(self, reset=False):
        dut = self.dut
        rng = self.rng

        response = self.lk_pipe.popleft()
        if response is None:
            dut.lk_code_i.value = rng.getrandbits(16)
            dut.lk_len_i.value = rng.getrandbits(5)
            dut.lk_perr_i.value = 0
        else:
            code, length, perr = response
            dut.lk_code_i.value = code
            dut.lk_len_i.value = length
            dut.lk_perr_i.value = int(perr)

        qt_request = self.qt_pipe.popleft()
        if qt_request is None:
            dut.qt_rd_data_i.value = rng.getrandbits(8)
        else:
            table, index = qt_request
            dut.qt_rd_data_i.value = self.qt[table][index]

        dht_request = self.dht_pipe.popleft()
        if dht_request is None:
            dut.dht_rd_data_i.value = rng.getrandbits(8)
        else:
            table, index = dht_request
            value = self.table_set.dht_byte(table, index)
            assert value is not None, f"DHT read of table {table} index {index} past its end"
            dut.dht_rd_data_i.value = value

        if self.current is None and self.queue and rng.random() >= self.gap:
            self.current = self.queue.popleft()
        if self.current is None:
            dut.sym_valid_i.value = 0
            dut.sym_i.value = rng.getrandbits(SYM_BITS)
            dut.sym_row_i.value = rng.getrandbits(10)
            dut.sym_dflt_i.value = rng.getrandbits(1)
        else:
            dut.sym_valid_i.value = 1
            dut.sym_i.value = pack_fields(SYM_FIELDS, vars(self.current))
            dut.sym_row_i.value = self.current.row
            dut.sym_dflt_i.value = int(self.current.dflt)

        dut.bs_tready_i.value = int(rng.random() < self.ready_p)
        dut.set_id_i.value = self.set_id
        dut.set_changed_i.value = int(self.changed_now)
        dut.resend_i.value = int(self.resend_now)
        dut.left_map_i.value = self.map_now
        dut.frame_begin_i.value = int(self.begin_now)
        if self.verdict_now is None:
            dut.verdict_valid_i.value = 0
            dut.verdict_reject_i.value = rng.getrandbits(1)
        else:
            dut.verdict_valid_i.value = 1
            dut.verdict_reject_i.value = int(self.verdict_now)
        if reset:
            dut.rst_ni.value = 0

        await ReadOnly()
        if reset:
            for name in ("bs_tvalid_o", "sym_ready_o", "lk_valid_o", "frame_done_o", "abort_o",
                         "pk_mcu_done_o", "slice_bytes_valid_o", "hdr_done_o"):
                assert not int(getattr(dut, name).value), f"{name} high in reset"
            self.reset_pipes()
            self.carried = False
            self.resend_now = False
        else:
            self.sample()
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def sample(self):
        dut = self.dut
        self.sample_lookup()

        if int(dut.qt_rd_en_o.value):
            self.events["qt_reads"] += 1
            self.qt_pipe.append((int(dut.qt_rd_table_o.value), int(dut.qt_rd_index_o.value)))
        else:
            self.qt_pipe.append(None)
        if int(dut.dht_rd_en_o.value):
            self.events["dht_reads"] += 1
            self.dht_pipe.append((int(dut.dht_rd_table_o.value), int(dut.dht_rd_index_o.value)))
        else:
            self.dht_pipe.append(None)

        if self.current is not None and int(dut.sym_ready_o.value):
            self.events["accept"].append(self.cycle)
            if self.current.kind in (ref.SK_CODE, ref.SK_RAW) and self.current.mcu_last:
                self.events["mcus_sent"] += 1
            if self.current.terminates():
                self.events["term_accept"].append(self.cycle)
            self.current = None

        self.sample_output()

        if int(dut.abort_o.value):
            self.events["abort"].append(self.cycle)
            self.cut_after_abort()
        if int(dut.ev_parity_o.value):
            self.events["parity"].append(self.cycle)
        lost = int(dut.lost_o.value)
        if lost >> 20:
            self.events["lost"].append((self.cycle, (lost >> 10) & 0x3FF, lost & 0x3FF))
        if int(dut.frame_done_o.value):
            self.events["frame_done"].append(self.cycle)
        if int(dut.ev_frame_done_o.value):
            self.events["ev_frame_done"].append(self.cycle)
        hdr_done = int(dut.hdr_done_o.value)
        if hdr_done and not self.hdr_done_prev:
            self.events["hdr_done_rise"].append(self.cycle)
        self.hdr_done_prev = hdr_done
        if int(dut.pk_mcu_done_o.value):
            self.events["mcu_done"].append(int(dut.pk_data_bits_o.value))
        if int(dut.slice_bytes_valid_o.value):
            self.events["slice_bytes"].append(int(dut.slice_bytes_o.value))

    def sample_lookup(self):
        dut = self.dut
        if not int(dut.lk_valid_o.value):
            self.lk_pipe.append(None)
            return
        table = int(dut.lk_table_o.value)
        symbol = int(dut.lk_symbol_o.value)
        dflt = int(dut.lk_dflt_o.value)
        # a look-up of slice data goes with the symbol taken in the same cycle, one of the header with none
        accepting = self.current is not None and int(dut.sym_ready_o.value)
        want_dflt = accepting and self.frame.link and self.current.dflt
        assert dflt == int(want_dflt), f"cycle {self.cycle}: lk_dflt_o {dflt}, expected {int(want_dflt)}"
        table_set = self.frame.default_set if dflt else self.table_set
        assert table < len(table_set.codes), f"look-up of table {table}"
        assert symbol in table_set.codes[table], f"look-up of symbol {symbol:#x} not in table {table}"
        code, length = table_set.codes[table][symbol]
        perr = self.perr_lookup is not None and self.lookups == self.perr_lookup
        # the default set is a constant table and never fails parity
        perr = perr or (accepting and self.current.perr and not dflt)
        self.lookups += 1
        self.lk_pipe.append((code, length, perr))

    def cut_after_abort(self):
        """The symbols already inside jv_sym still come, then SK_ABORT, unless the frame ends first."""
        frame = self.frame
        kept = []
        if self.events["term_accept"] or (self.current is not None and self.current.terminates()):
            self.queue = deque()
            return
        for _ in range(frame.abort_tail):
            if not self.queue:
                break
            sym = self.queue.popleft()
            kept.append(sym)
            if sym.terminates():
                break
        if not kept or not kept[-1].terminates():
            kept.append(ref.Sym(ref.SK_ABORT))
        self.queue = deque(kept)
        self.abort_cut_cycle = self.cycle
        if frame.abort_delay:
            self.hold_until = self.cycle + frame.abort_delay

    def sample_output(self):
        dut = self.dut
        valid = int(dut.bs_tvalid_o.value)
        if self.held_beat is not None:
            assert valid, f"cycle {self.cycle}: TVALID dropped before the handshake"
            now = (int(dut.bs_tdata_o.value), int(dut.bs_tkeep_o.value), int(dut.bs_tlast_o.value),
                   int(dut.bs_tuser_o.value))
            assert now == self.held_beat, f"cycle {self.cycle}: beat changed while stalled"
        if not valid:
            self.held_beat = None
            return
        beat = (int(dut.bs_tdata_o.value), int(dut.bs_tkeep_o.value), int(dut.bs_tlast_o.value),
                int(dut.bs_tuser_o.value))
        if not int(dut.bs_tready_i.value):
            self.held_beat = beat
            return
        self.held_beat = None
        data, keep, last, user = beat
        assert keep & (keep + 1) == 0 and keep & 1, f"cycle {self.cycle}: TKEEP {keep:#04x} not contiguous"
        assert last or keep == 0xFF, f"cycle {self.cycle}: partial TKEEP {keep:#04x} before TLAST"
        if self.partial_tuser is None:
            self.partial_tuser = user
        assert user == self.partial_tuser, f"cycle {self.cycle}: TUSER changed inside a packet"
        self.partial += list(data.to_bytes(8, "little")[:bin(keep).count("1")])
        self.beats_out += 1
        if last:
            self.packets.append((user, bytes(self.partial)))
            self.events["last_beat"].append(self.cycle)
            self.partial = []
            self.partial_tuser = None

    async def run_frame(self, frame, limit=200000):
        """Frame start, verdict, symbols, and wait for frame_done_o; returns the frame's events."""
        rng = self.rng
        self.events = {key: ([] if isinstance(value, list) else 0) for key, value in self.events.items()}
        self.packets = []
        self.lookups = 0
        self.hold_until = None
        self.set_frame(frame)
        self.stale_map()
        self.begin_now = True
        await self.step()
        self.begin_now = False
        # a resend request of the previous frame is held through frame_begin_i
        self.resend_now = False
        # the set of the frame, valid from the cycle after frame_begin_i, which may announce a change
        self.set_id = frame.set_id
        self.changed_now = frame.set_changed
        if frame.set_changed:
            self.carried = False
        await self.step()
        self.changed_now = False
        if frame.resend is not None:
            assert frame.link and not frame.reject, "a resend comes only with an accepted link frame"
        if frame.link:
            # a resend header carries the lengths and counts as one that carried the set
            frame.carry = not self.carried or frame.resend is not None
            if not frame.reject:
                self.carried = True
        self.perr_lookup = frame.abort_lookup
        if frame.abort_lookup is not None:
            self.perr_lookup = frame.header_lookups() + frame.abort_lookup
        if frame.header_abort is not None:
            assert frame.carry and frame.header_abort < frame.header_lookups()
            self.perr_lookup = frame.header_abort
        for _ in range(rng.randint(1, 4)):
            await self.step()
        self.verdict_now = frame.reject
        self.resend_now = frame.resend == 0
        verdict_cycle = self.cycle
        await self.step()
        self.verdict_now = None
        # jv_md_band takes the frame's map at the edge that ends the verdict cycle
        if frame.link and not frame.reject:
            self.map_now = frame.left_map_value()
        if frame.resend is not None:
            for _ in range(frame.resend - 1):
                await self.step()
            self.resend_now = True
        self.events["verdict"] = verdict_cycle
        if frame.reject:
            for _ in range(100):
                await self.step()
            return self.events
        self.queue = deque(frame.symbols)
        start = self.cycle
        while not self.events["frame_done"]:
            saved_gap = self.gap
            if self.hold_until is not None and self.cycle < self.hold_until:
                self.gap = 1.0
            await self.step()
            self.gap = saved_gap
            assert self.cycle - start < limit, f"frame {frame.number} not done in {limit} cycles"
        for _ in range(rng.randint(0, 6)):
            await self.step()
        return self.events

    def check_frame(self, frame, events):
        expected, result = frame.expected()
        label = f"frame {frame.number}"
        if frame.reject:
            assert not self.packets, f"{label}: rejected frame produced output"
            assert not events["frame_done"] and not events["hdr_done_rise"], f"{label}: status after reject"
            return
        assert len(self.packets) == len(expected), (
            f"{label}: {len(self.packets)} packets, expected {len(expected)}")
        for index, ((user, data), (user_ref, data_ref)) in enumerate(zip(self.packets, expected)):
            assert user == user_ref, f"{label} packet {index}: TUSER {user:#x}, expected {user_ref:#x}"
            if data != data_ref:
                pairs = zip(data, data_ref)
                first = next((i for i, (a, b) in enumerate(pairs) if a != b), min(len(data), len(data_ref)))
                raise AssertionError(
                    f"{label} packet {index}: {len(data)} bytes, expected {len(data_ref)}, first difference "
                    f"at {first}: got {data[first:first + 12].hex()} "
                    f"expected {data_ref[first:first + 12].hex()}")
        if not frame.link:
            check_stream_structure(b"".join(data for _, data in self.packets))
        reports = events["mcu_done"]
        if result.aborted:
            # every accepted mcu_last symbol is reported, the dropped ones with any value
            sent = events["mcus_sent"]
            assert len(reports) == sent, f"{label}: {len(reports)} MCU reports for {sent} MCUs sent"
            reports = reports[:len(result.data_bits)]
        first = next((i for i, (a, b) in enumerate(zip(reports, result.data_bits)) if a != b),
                     min(len(reports), len(result.data_bits)))
        assert reports == result.data_bits, (
            f"{label}: D reports from MCU {first} {reports[first:first + 4]}, expected "
            f"{result.data_bits[first:first + 4]} ({len(reports)} vs {len(result.data_bits)} reports)")
        assert events["slice_bytes"] == [len(data) for _, data in expected[1:]], (
            f"{label}: slice bytes {events['slice_bytes']}")
        assert len(events["frame_done"]) == 1, f"{label}: frame_done_o pulses {events['frame_done']}"
        assert len(events["hdr_done_rise"]) == 1, f"{label}: hdr_done_o rose {events['hdr_done_rise']}"
        header_last = events["last_beat"][0]
        assert header_last < events["hdr_done_rise"][0] <= header_last + 3, (
            f"{label}: hdr_done_o at {events['hdr_done_rise'][0]}, header left at {header_last}")
        done = events["frame_done"][0]
        eoi_cycle = events["last_beat"][-1]
        assert eoi_cycle < done <= eoi_cycle + 4 or result.aborted, (
            f"{label}: frame_done_o at {done}, EOI beat at {eoi_cycle}")
        expected_reads = 64 * (1 if frame.chroma == ref.CF_GRAY and not frame.link else 2)
        assert events["qt_reads"] == expected_reads, f"{label}: {events['qt_reads']} QT reads"
        if frame.link:
            # symbols taken in the two cycles before a parity error is seen may still be looked up
            if frame.header_abort is not None:
                low = high = frame.header_lookups()
            else:
                low = frame.header_lookups() + result.lookups
                high = low + 2 * len(result.lost)
            assert low <= self.lookups <= high, f"{label}: {self.lookups} look-ups, expected {low} to {high}"
            lost = [(first, last) for _, first, last in events["lost"]]
            assert lost == [(first, last) for _, first, last in result.lost], (
                f"{label}: lost_o rows {lost}, expected {[(f, l) for _, f, l in result.lost]}")
            ends = [i for i, sym in enumerate(frame.symbols) if sym.kind == ref.SK_ROW_END]
            for (cycle, _, _), (index, _, _) in zip(events["lost"], result.lost):
                taken = events["accept"][ends[index]]
                assert cycle == taken + 3, f"{label}: lost_o of slice {index} at {cycle}, row end taken at {taken}"
                assert cycle < events["last_beat"][1 + index], (
                    f"{label}: lost_o of slice {index} at {cycle}, after its last beat")
        if result.aborted:
            assert len(events["abort"]) == 1 and events["parity"] == events["abort"], (
                f"{label}: abort_o {events['abort']} ev_parity_o {events['parity']}")
            assert not events["ev_frame_done"], f"{label}: ev_frame_done_o after an abort"
            term = events["term_accept"]
            assert len(term) == 1, f"{label}: terminating symbols accepted at {term}"
            later = max(term[0], eoi_cycle)
            assert later < done <= later + 4, (
                f"{label}: frame_done_o at {done}, terminator at {term[0]}, EOI at {eoi_cycle}")
        else:
            assert not events["abort"], f"{label}: abort_o {events['abort']}"
            assert len(events["parity"]) == len(result.lost), (
                f"{label}: ev_parity_o {events['parity']} for {len(result.lost)} slices with a parity error")
            assert events["ev_frame_done"] == events["frame_done"], f"{label}: ev_frame_done_o mismatch"
        return result


def random_symbols(rng, table_set, rows, mcus_per_row, rows_per_slice, max_syms=12, raw=0.05,
                   heavy=False):
    """Random symbol stream with the row, slice and MCU flags of a frame."""
    symbols = []
    for row in range(rows):
        for _ in range(mcus_per_row):
            count = rng.randint(1, max_syms)
            for index in range(count):
                if heavy:
                    # 32 bits of which 31 are ones, seven output bytes once stuffed
                    sym = ref.Sym(ref.SK_CODE, ref.TABLE_AC_LUMA, 0xFA, 0xFFFF, 16)
                elif rng.random() < raw:
                    length = rng.randint(0, 16)
                    sym = ref.Sym(ref.SK_RAW, extra=rng.getrandbits(16), extra_len=length)
                else:
                    table = rng.randrange(4)
                    symbol = rng.choice(table_set.symbols(table))
                    length = rng.choice([0, 0, rng.randint(0, 16), 16])
                    sym = ref.Sym(ref.SK_CODE, table, symbol, rng.getrandbits(16), length)
                sym.mcu_last = index == count - 1
                symbols.append(sym)
        last_row = row == rows - 1
        symbols.append(ref.Sym(ref.SK_ROW_END, slice_last=(row + 1) % rows_per_slice == 0 or last_row,
                               frame_last=last_row))
    return symbols


def frame_geometry(rng, chroma, max_columns=6, max_rows=4):
    mcu_w, mcu_h, _ = ref.MCU_SHAPE[chroma]
    width = rng.randint(1, max_columns * mcu_w)
    height = rng.randint(1, max_rows * mcu_h)
    return width, height


async def begin(dut, seed_offset):
    rng = random.Random(SEED * 1000 + seed_offset)
    bench = PackBench(dut, rng)
    await bench.start()
    return bench, rng


@cocotb.test()
async def test_headers(dut):
    """Header packet of every chroma format, default and random tables, plus a rejected frame."""
    bench, rng = await begin(dut, 1)
    start_watchdog(dut.clk_i, 200000)
    number = 7
    header_cycles = {}
    for chroma in (ref.CF_GRAY, ref.CF_420, ref.CF_422, ref.CF_444):
        for tables in ("default", "random"):
            table_set = annex_k_set() if tables == "default" else random_set(rng)
            width, height = frame_geometry(rng, chroma)
            rows = ref.mcu_rows(chroma, height)
            symbols = random_symbols(rng, table_set, rows, ref.mcu_columns(chroma, width), 2, max_syms=3)
            frame = Frame(number, chroma, width, height, table_set, random_qt(rng), symbols)
            bench.ready_p = 1.0
            events = await bench.run_frame(frame)
            bench.check_frame(frame, events)
            header_cycles[(chroma, tables)] = events["last_beat"][0] - events["verdict"]
            number = (number + 4099) & 0xFFFF
        reject = Frame(number, chroma, 64, 16, annex_k_set(), random_qt(rng), [], reject=True)
        events = await bench.run_frame(reject)
        bench.check_frame(reject, events)
        number = (number + 1) & 0xFFFF
    for (chroma, tables), cycles in header_cycles.items():
        dut._log.info("header chroma %d %s tables: %d cycles from verdict to TLAST", chroma, tables, cycles)
    record_metric("pack_header_cycles_420_default", header_cycles[(ref.CF_420, "default")], "cycles")
    record_metric("pack_header_cycles_gray_default", header_cycles[(ref.CF_GRAY, "default")], "cycles")


@cocotb.test()
async def test_random_streams(dut):
    """Random symbols, slices and backpressure over several frames, with packets, D and status checked."""
    bench, rng = await begin(dut, 2)
    start_watchdog(dut.clk_i, 600000)
    for number in range(12):
        chroma = rng.choice((ref.CF_GRAY, ref.CF_420, ref.CF_422, ref.CF_444))
        table_set = annex_k_set() if rng.random() < 0.5 else random_set(rng)
        width, height = frame_geometry(rng, chroma, 8, 10)
        rows = ref.mcu_rows(chroma, height)
        columns = ref.mcu_columns(chroma, width)
        symbols = random_symbols(rng, table_set, rows, columns, rng.randint(1, 4))
        bench.gap = rng.choice((0.0, 0.1, 0.5))
        bench.ready_p = rng.choice((1.0, 0.8, 0.5, 0.2))
        frame = Frame(number, chroma, width, height, table_set, random_qt(rng), symbols)
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)


@cocotb.test()
async def test_throughput(dut):
    """One symbol per cycle with the output ready, for ordinary and stuffing-heavy streams."""
    bench, rng = await begin(dut, 3)
    start_watchdog(dut.clk_i, 200000)
    for heavy in (False, True):
        table_set = annex_k_set()
        rows, columns, rows_per_slice = 6, 40, 2
        symbols = random_symbols(rng, table_set, rows, columns, rows_per_slice, max_syms=20, heavy=heavy)
        frame = Frame(int(heavy), ref.CF_444, columns * 8, rows * 8, table_set, random_qt(rng), symbols)
        bench.gap = 0.0
        bench.ready_p = 1.0
        events = await bench.run_frame(frame)
        result = bench.check_frame(frame, events)
        accepts = events["accept"]
        span = accepts[-1] - accepts[0] + 1
        bubbles = sum(1 for sym in symbols[:-1] if sym.kind == ref.SK_ROW_END and sym.slice_last)
        rate = len(accepts) / span
        out_bytes = sum(len(data) for _, data in bench.packets[1:])
        name = "heavy" if heavy else "mixed"
        dut._log.info("%s stream: %d symbols in %d cycles, %d packet-end bubbles, %.1f output bits per "
                      "symbol cycle", name, len(accepts), span, bubbles, 8 * out_bytes / span)
        assert span == len(accepts) + bubbles, (
            f"{name}: {len(accepts)} symbols took {span} cycles with {bubbles} packet ends")
        record_metric(f"pack_symbols_per_cycle_{name}", round(rate, 4), "symbols/cycle")
        record_metric(f"pack_output_bits_per_cycle_{name}", round(8 * out_bytes / span, 1), "bits/cycle")
        assert result.data_bits, "no MCU reports"


def straddle_symbols(rng, table_set, marker_row_end):
    """A first row whose last data byte is a stuffed 0xFF in byte lane 7, right before its marker."""
    tail = ref.Sym(ref.SK_CODE, ref.TABLE_AC_LUMA, 0xFA, 0x3FF, 10, mcu_last=True)
    for _ in range(20000):
        prefix = []
        for _ in range(rng.randint(1, 12)):
            table = rng.randrange(4)
            symbol = rng.choice(table_set.symbols(table))
            size = rng.randint(0, 11)
            prefix.append(ref.Sym(ref.SK_CODE, table, symbol, rng.getrandbits(size), size))
        row = prefix + [tail, marker_row_end]
        packet = ref.pack_frame(row, table_set, 0).packets[0][1]
        if packet[-4:-2] != b"\xFF\x00" or (len(packet) - 4) % 8 != 7:
            continue
        total = sum(table_set.codes[s.table][s.symbol][1] + s.extra_len for s in row[:-1])
        if total % 8 == 0:
            return row
    raise AssertionError("no straddling sequence found")


@cocotb.test()
async def test_straddle_before_marker(dut):
    """A stuffed 0xFF straddling two output words just before RSTn, and before EOI."""
    bench, rng = await begin(dut, 4)
    start_watchdog(dut.clk_i, 200000)
    table_set = annex_k_set()
    for case, ready in enumerate((1.0, 0.3, 1.0, 0.5)):
        eoi = case >= 2
        first = straddle_symbols(rng, table_set, ref.Sym(ref.SK_ROW_END, slice_last=True, frame_last=eoi))
        symbols = list(first)
        if not eoi:
            symbols += random_symbols(rng, table_set, 1, 3, 1)
        frame = Frame(case, ref.CF_444, 64, 8 * (1 if eoi else 2), table_set, random_qt(rng), symbols)
        bench.ready_p = ready
        bench.gap = 0.0 if case % 2 == 0 else 0.3
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        data = bench.packets[1][1]
        marker = b"\xFF\xD9" if eoi else b"\xFF\xD0"
        position = len(data) - 4
        assert data[position:] == b"\xFF\x00" + marker and position % 8 == 7, "case not constructed"
        # the pair sits in lane 7 of one beat and lane 0 of the next, the marker follows in lanes 1 and 2
        dut._log.info("straddle case %d: FF at byte %d of a %d-byte slice packet before %s", case, position,
                      len(data), marker.hex())


@cocotb.test()
async def test_parity_abort(dut):
    """Parity errors from the look-up stand-in end the frame with padding and EOI."""
    bench, rng = await begin(dut, 5)
    start_watchdog(dut.clk_i, 600000)
    cases = []
    for number in range(10):
        table_set = annex_k_set() if number % 2 else random_set(rng)
        rows, columns, rows_per_slice = 4, 5, 2
        symbols = random_symbols(rng, table_set, rows, columns, rows_per_slice, max_syms=8, raw=0.0)
        code_positions = [i for i, sym in enumerate(symbols) if sym.kind == ref.SK_CODE]
        if number == 0:
            lookup = 0
        elif number == 1:
            # first symbol of the second slice
            boundary = next(i for i, sym in enumerate(symbols)
                            if sym.kind == ref.SK_ROW_END and sym.slice_last)
            lookup = code_positions.index(next(p for p in code_positions if p > boundary))
        elif number == 2:
            # last symbol before the frame's last row end, which is then already on its way
            lookup = len(code_positions) - 1
        else:
            lookup = rng.randrange(len(code_positions))
        tail = rng.choice((0, 1, 3, 20, 1000))
        delay = 300 if number in (3, 7) else 0
        chroma = rng.choice((ref.CF_GRAY, ref.CF_420, ref.CF_444))
        mcu_w, mcu_h, _ = ref.MCU_SHAPE[chroma]
        cases.append(Frame(number, chroma, columns * mcu_w, rows * mcu_h, table_set, random_qt(rng),
                           symbols, abort_lookup=lookup, abort_tail=tail, abort_delay=delay))
    for frame in cases:
        bench.gap = rng.choice((0.0, 0.2))
        bench.ready_p = rng.choice((1.0, 0.4))
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        assert frame.expected()[1].aborted
        # a normal frame after each abort
        follow = Frame(frame.number + 100, ref.CF_444, 16, 16, frame.table_set, random_qt(rng),
                       random_symbols(rng, frame.table_set, 2, 2, 1))
        events = await bench.run_frame(follow)
        bench.check_frame(follow, events)


def build_coeffs_tool():
    source = REPO / "dv" / "model" / "jv_model" / "coeffs.c"
    binary = BUILD / "coeffs"
    if not binary.exists() or binary.stat().st_mtime < source.stat().st_mtime:
        subprocess.run(["cc", "-O2", "-o", str(binary), str(source), "-ljpeg"], check=True)
    return binary


def libjpeg_coefficients(jpeg, name):
    binary = build_coeffs_tool()
    path = BUILD / f"{name}.jpg"
    out = BUILD / f"{name}.bin"
    path.write_bytes(jpeg)
    run = subprocess.run([str(binary), str(path), str(out)], capture_output=True, text=True)
    assert run.returncode == 0, f"libjpeg-turbo rejected {name}: {run.stderr.strip()}"
    raw = out.read_bytes()
    lines = raw.split(b"\n")
    count = int(lines[0])
    components = [tuple(int(v) for v in lines[1 + i].split()) for i in range(count)]
    offset = sum(len(line) + 1 for line in lines[:1 + count])
    blocks = {}
    for ident, _, _, rows, columns in components:
        plane = {}
        for row in range(rows):
            for column in range(columns):
                values = [int.from_bytes(raw[offset + 2 * i:offset + 2 * i + 2], "little", signed=True)
                          for i in range(64)]
                plane[(row, column)] = values
                offset += 128
        blocks[ident] = plane
    return blocks


@cocotb.test()
async def test_libjpeg_decode(dut):
    """JPEG-valid frames in every chroma format decode with libjpeg-turbo to the coded coefficients."""
    bench, rng = await begin(dut, 6)
    start_watchdog(dut.clk_i, 800000)
    names = {ref.CF_GRAY: "gray", ref.CF_420: "420", ref.CF_422: "422", ref.CF_444: "444"}
    for number, chroma in enumerate((ref.CF_GRAY, ref.CF_420, ref.CF_422, ref.CF_444)):
        table_set = annex_k_set() if number % 2 == 0 else random_set(rng, full=True)
        width, height = frame_geometry(rng, chroma, 5, 5)
        symbols, blocks = ref.jpeg_frame(rng, chroma, width, height, rng.randint(1, 3))
        frame = Frame(number, chroma, width, height, table_set, random_qt(rng), symbols)
        bench.ready_p = 0.7
        bench.gap = 0.1
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        jpeg = b"".join(data for _, data in bench.packets)
        decoded = libjpeg_coefficients(jpeg, f"decode_{names[chroma]}")
        idents = {1: "Y", 2: "Cb", 3: "Cr"}
        assert set(decoded) == ({1} if chroma == ref.CF_GRAY else {1, 2, 3})
        for ident, plane in decoded.items():
            coded = blocks[idents[ident]]
            assert set(plane) == set(coded), f"{names[chroma]} component {ident}: block grid differs"
            for position, values in plane.items():
                assert values == coded[position], (
                    f"{names[chroma]} component {ident} block {position}: libjpeg-turbo {values[:8]}..., "
                    f"coded {coded[position][:8]}...")
        dut._log.info("%s %dx%d: %d blocks decoded by libjpeg-turbo", names[chroma], width, height,
                      sum(len(p) for p in decoded.values()))


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in mid-slice under backpressure, then a frame that starts in the first cycle after it."""
    bench, rng = await begin(dut, 7)
    start_watchdog(dut.clk_i, 400000)
    table_set = annex_k_set()
    for stop_after in (40, 400, 900):
        # long enough that no frame ends before its reset
        symbols = random_symbols(rng, table_set, 6, 8, 2, max_syms=24)
        frame = Frame(3, ref.CF_420, 128, 96, table_set, random_qt(rng), symbols)
        bench.set_frame(frame)
        bench.events["frame_done"] = []
        bench.begin_now = True
        await bench.step()
        bench.begin_now = False
        await bench.step()
        await bench.step()
        bench.verdict_now = False
        await bench.step()
        bench.verdict_now = None
        bench.queue = deque(symbols)
        bench.ready_p = 0.3
        for _ in range(stop_after):
            await bench.step()
        assert not bench.events["frame_done"], "frame ended before the reset"
        for _ in range(3):
            await bench.step(reset=True)
        bench.reset_pipes()
        dut.rst_ni.value = 1
        # the first cycle after reset starts the next frame
        follow = Frame(0, rng.choice((ref.CF_GRAY, ref.CF_422)), 40, 24, table_set, random_qt(rng),
                       random_symbols(rng, table_set, 2, 3, 1))
        bench.ready_p = 0.6
        events = await bench.run_frame(follow)
        bench.check_frame(follow, events)


def link_symbols(rng, table_set, rows, columns, rows_per_slice, max_syms=12, raw=0.05, dflt=0.0, drops=0.0,
                 perr=0.0):
    """Random MB symbols, each MB led by a side symbol, with a row end after the last MB of every slice.

    A slice uses the default set with probability dflt. With probability drops it ends early at a random
    MB, from where its MBs are dropped (one item of no bits each), and with probability perr a look-up of
    one of its symbols, or now and then of two, fails parity unless the slice uses the default set.
    """
    symbols = []
    for first_row in range(0, rows, rows_per_slice):
        slice_rows = range(first_row, min(first_row + rows_per_slice, rows))
        slice_dflt = rng.random() < dflt
        end = rng.randrange(len(slice_rows) * columns) if rng.random() < drops else None
        start = len(symbols)
        position = 0
        for row in slice_rows:
            for _ in range(columns):
                if end is not None and position >= end:
                    symbols.append(ref.Sym(ref.SK_RAW, mcu_last=True, row=row, dflt=slice_dflt))
                    position += 1
                    continue
                position += 1
                count = rng.randint(1, max_syms)
                for index in range(count):
                    if index == 0:
                        table = ref.TABLE_SIDE
                    elif rng.random() < raw:
                        sym = ref.Sym(ref.SK_RAW, extra=rng.getrandbits(16), extra_len=rng.randint(0, 16))
                        sym.mcu_last = index == count - 1
                        sym.row, sym.dflt = row, slice_dflt
                        symbols.append(sym)
                        continue
                    else:
                        table = rng.randrange(5)
                    symbol = rng.choice(table_set.symbols(table))
                    length = rng.choice([0, 0, rng.randint(0, 11), 16])
                    sym = ref.Sym(ref.SK_CODE, table, symbol, rng.getrandbits(16), length, row=row, dflt=slice_dflt)
                    sym.mcu_last = index == count - 1
                    symbols.append(sym)
        codes = [sym for sym in symbols[start:] if sym.kind == ref.SK_CODE]
        if codes and rng.random() < perr:
            for sym in rng.sample(codes, min(len(codes), 1 if rng.random() < 0.7 else 2)):
                sym.perr = True
        last_row = slice_rows[-1] == rows - 1
        symbols.append(ref.Sym(ref.SK_ROW_END, slice_last=True, frame_last=last_row, row=slice_rows[-1],
                               dflt=slice_dflt))
    return symbols


def random_left_open(rng, columns, kind=None):
    """A left map of the specification's form: column 0 never has its left samples."""
    kind = kind or rng.choice(("open", "open", "random", "closed", "alternate", "band"))
    if kind == "open":
        flags = [True] * columns
    elif kind == "random":
        flags = [rng.random() < 0.5 for _ in range(columns)]
    elif kind == "closed":
        flags = [False] * columns
    elif kind == "alternate":
        flags = [column % 2 == 1 for column in range(columns)]
    else:
        # a band of closed columns, and an open column past its right edge
        first = rng.randrange(columns)
        width = rng.randint(1, 8)
        flags = [not first <= column < first + width for column in range(columns)]
    flags[0] = False
    return flags


def link_frame(rng, number, table_set, set_id, max_columns=5, max_rows=4, rows_per_slice=None, exact=False,
               **options):
    width = 16 * max_columns if exact else rng.randint(1, 16 * max_columns)
    height = 16 * max_rows if exact else rng.randint(1, 16 * max_rows)
    columns = (width + 15) // 16
    rows = (height + 15) // 16
    if rows_per_slice is None:
        rows_per_slice = rng.randint(1, rows + 1)
    if "left_open" not in options:
        options["left_open"] = random_left_open(rng, columns)
    shape = {name: options.pop(name) for name in ("max_syms", "dflt", "drops", "perr") if name in options}
    symbols = link_symbols(rng, table_set, rows, columns, rows_per_slice, **shape)
    return Frame(number, ref.CF_420, width, height, table_set, random_qt(rng), symbols, link=True,
                 rows_per_slice=rows_per_slice, set_id=set_id, default_set=link_default_set(), **options)


async def run_header_plan(bench, rng, plan, ready_choices):
    """Run link and JPEG frames of a header plan and return whether each accepted link header carried the set.

    Each entry is (table set, identifier, set_changed_i, cycles from the verdict to resend_i or None, rejected,
    JPEG frame).
    """
    carried = []
    for number, (table_set, set_id, changed, resend, reject, jpeg) in enumerate(plan):
        bench.ready_p = rng.choice(ready_choices)
        bench.gap = rng.choice((0.0, 0.3))
        if jpeg:
            width, height = frame_geometry(rng, ref.CF_420, 3, 2)
            symbols = random_symbols(rng, table_set, ref.mcu_rows(ref.CF_420, height),
                                     ref.mcu_columns(ref.CF_420, width), 1, max_syms=3)
            frame = Frame(number, ref.CF_420, width, height, table_set, random_qt(rng), symbols,
                          set_id=set_id, set_changed=changed)
        else:
            frame = link_frame(rng, number, table_set, set_id, 3, 3, max_syms=4, reject=reject,
                               set_changed=changed, resend=resend)
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        if frame.link and not reject:
            carried.append(frame.carry)
            header = bench.packets[0][1]
            assert header[140] == int(frame.carry), f"frame {number}: flag byte {header[140]}"
            size = 141 + (412 if frame.carry else 0) + (ref.mcu_columns(ref.CF_420, frame.width) + 7) // 8 + 4
            assert len(header) == size, f"frame {number}: {len(header)} header bytes, {size} expected"
    return carried


@cocotb.test()
async def test_link_headers(dut):
    """Link frame headers with and without code lengths, across set changes, rejects and JPEG frames."""
    bench, rng = await begin(dut, 8)
    start_watchdog(dut.clk_i, 400000)
    default = link_default_set()
    built = link_random_set(rng)
    other = link_random_set(rng)
    # (table set, identifier, set_changed_i, rejected, JPEG frame)
    plan = [(default, 0, False, False, False), (default, 0, False, False, False),
            (built, 1, True, False, False), (built, 1, False, False, False),
            (other, 2, True, True, False), (other, 2, False, False, False),
            (other, 2, False, False, True), (other, 2, False, False, False),
            (default, 0, True, False, True), (default, 0, False, False, False),
            (built, 255, True, False, False), (built, 255, False, False, False)]
    plan = [(table_set, set_id, changed, None, reject, jpeg)
            for table_set, set_id, changed, reject, jpeg in plan]
    carried = await run_header_plan(bench, rng, plan, (1.0, 0.6))
    assert carried == [True, False, True, False, True, False, True, True, False], carried


@cocotb.test()
async def test_link_resend(dut):
    """A resend request makes a link header carry the code lengths of an unchanged set.

    The request rises in the verdict cycle or some cycles later, meets a set change, a rejected frame and a JPEG
    frame, and a resent header counts as one that carried the set.
    """
    bench, rng = await begin(dut, 15)
    start_watchdog(dut.clk_i, 400000)
    default = link_default_set()
    built = link_random_set(rng)
    # (table set, identifier, set_changed_i, cycles from the verdict to resend_i, rejected, JPEG frame)
    plan = [(default, 0, False, None, False, False), (default, 0, False, 0, False, False),
            (default, 0, False, None, False, False), (default, 0, False, 1, False, False),
            (default, 0, False, None, False, False), (built, 6, True, 0, False, False),
            (built, 6, False, None, False, False), (built, 6, False, 60, False, False),
            (built, 6, False, None, True, False), (built, 6, False, None, False, False),
            (built, 6, False, 1, False, False), (built, 6, False, None, False, True),
            (built, 6, False, None, False, False), (built, 6, False, 0, False, False),
            (built, 6, False, 0, False, False)]
    carried = await run_header_plan(bench, rng, plan, (1.0, 0.5))
    assert carried == [True, True, False, True, False, True, False, True, False, True, False, True, True], carried


@cocotb.test()
async def test_link_left_map(dut):
    """Left maps of one to 256 MB columns, with and without code lengths and with a header parity error.

    The map bytes follow the code lengths or byte 140, one bit per column, and the CRC covers them. A
    parity error while the header reads the code lengths still sends the map before the CRC.
    """
    bench, rng = await begin(dut, 16)
    start_watchdog(dut.clk_i, 2000000)
    table_set = link_random_set(rng)
    kinds = ("open", "random", "closed", "alternate", "band")
    cases = [(1, "open"), (7, "random"), (8, "alternate"), (9, "band"), (16, "random"), (17, "closed"),
             (MAX_MB_COLS - 1, "random"), (MAX_MB_COLS, "alternate"), (MAX_MB_COLS, "random"),
             (rng.randint(2, MAX_MB_COLS), "band"), (rng.randint(2, MAX_MB_COLS), rng.choice(kinds)),
             (rng.randint(2, MAX_MB_COLS), "random")]
    seen = {"carried": 0, "bare": 0, "header_abort": 0, "past_byte": 0}
    for case, (columns, kind) in enumerate(cases):
        left_open = random_left_open(rng, columns, kind)
        abort = case in (3, 8)
        changed = case % 3 == 0 or abort
        width = 16 * columns - rng.randrange(16)
        frame = Frame(500 + case, ref.CF_420, width, rng.randint(1, 16), table_set, random_qt(rng),
                      link_symbols(rng, table_set, 1, columns, 1, max_syms=2), link=True, set_id=5,
                      set_changed=changed, default_set=link_default_set(), left_open=left_open)
        if abort:
            # the carry is decided when the frame starts, and a changed set is always carried
            frame.header_abort = rng.randrange(len(ref.LENGTH_ORDER))
            for sym in frame.symbols:
                sym.perr = False
        bench.gap = rng.choice((0.0, 0.3))
        bench.ready_p = rng.choice((1.0, 0.5))
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        header = bench.packets[0][1]
        lengths = 412 if frame.carry else 0
        map_bytes = (columns + 7) // 8
        size = 141 + lengths + map_bytes + 4
        assert len(header) == size, f"frame {frame.number}: {len(header)} header bytes, {size} expected"
        expected = bytearray(map_bytes)
        for column in range(columns):
            if left_open[column]:
                expected[column // 8] |= 0x80 >> (column % 8)
        got = header[141 + lengths:141 + lengths + map_bytes]
        assert got == bytes(expected), f"frame {frame.number}: left map {got.hex()}, expected {expected.hex()}"
        seen["carried" if frame.carry else "bare"] += 1
        seen["header_abort"] += int(frame.header_abort is not None)
        seen["past_byte"] += int(columns % 8 != 0)
        dut._log.info("left map of %d columns (%s): %s", columns, kind, got.hex())
        if abort:
            follow = link_frame(rng, 600 + case, table_set, 5, 3, 2, max_syms=3)
            events = await bench.run_frame(follow)
            bench.check_frame(follow, events)
    assert all(seen.values()), f"a map case never came up: {seen}"


@cocotb.test()
async def test_link_random_streams(dut):
    """Random link MB streams over several slices and frames, with gaps and output backpressure."""
    bench, rng = await begin(dut, 9)
    start_watchdog(dut.clk_i, 800000)
    sets = [(link_default_set(), 0), (link_random_set(rng), 1), (link_random_set(rng), 2)]
    for number in range(10):
        table_set, set_id = sets[min(number // 3, 2)]
        bench.gap = rng.choice((0.0, 0.1, 0.5))
        bench.ready_p = rng.choice((1.0, 0.8, 0.5, 0.2))
        frame = link_frame(rng, 1000 + 7 * number, table_set, set_id, 6, 5, set_changed=number % 3 == 0)
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        slices = len(bench.packets) - 1
        dut._log.info("link frame %d: %d slices, %d bytes", frame.number, slices,
                      sum(len(data) for _, data in bench.packets))


@cocotb.test()
async def test_link_throughput(dut):
    """Link symbols at one per cycle with the output ready, apart from a bounded pause per slice."""
    bench, rng = await begin(dut, 10)
    start_watchdog(dut.clk_i, 200000)
    table_set = link_default_set()
    frame = link_frame(rng, 5, table_set, 0, 30, 6, rows_per_slice=2, exact=True, max_syms=20)
    bench.gap = 0.0
    bench.ready_p = 1.0
    events = await bench.run_frame(frame)
    bench.check_frame(frame, events)
    accepts = events["accept"]
    span = accepts[-1] - accepts[0] + 1
    pauses = sum(1 for sym in frame.symbols[:-1] if sym.kind == ref.SK_ROW_END)
    stall = (span - len(accepts)) / max(pauses, 1)
    dut._log.info("link stream: %d symbols in %d cycles, %d slice ends, %.1f cycles each", len(accepts), span,
                  pauses, stall)
    record_metric("pack_link_symbols_per_cycle", round(len(accepts) / span, 4), "symbols/cycle")
    record_metric("pack_link_slice_pause", round(stall, 1), "cycles")
    assert span - len(accepts) <= 16 * pauses, f"{span - len(accepts)} idle cycles for {pauses} slice ends"


@cocotb.test()
async def test_link_parity_slices(dut):
    """Parity errors on MB data end only their slice, at a slice start, mid-slice and on the last symbol.

    A parity error while the header reads the code lengths still ends the frame after the header.
    """
    bench, rng = await begin(dut, 11)
    start_watchdog(dut.clk_i, 800000)
    table_set = link_random_set(rng)
    placed = {"first": 0, "last": 0, "twice": 0, "next_slice": 0}
    for case in range(12):
        frame = link_frame(rng, 40 + case, table_set, 3, 4, 4, max_syms=8, set_changed=case in (0, 6),
                           perr=1.0 if case == 4 else 0.5, rows_per_slice=1 if case in (4, 5) else None,
                           exact=case == 4,
                           drops=0.3 if case >= 8 else 0.0, dflt=0.3 if case >= 10 else 0.0)
        slices = split_slices(frame.symbols)
        if case < 4:
            # one slice, with its failing symbol at the slice start, at the end or twice
            for sym in frame.symbols:
                sym.perr = False
            chosen = rng.choice(slices)
            codes = [sym for sym in chosen if sym.kind == ref.SK_CODE and not sym.dflt]
            if case == 0:
                codes[0].perr = True
            elif case == 1:
                codes[-1].perr = True
            elif case == 2:
                for sym in codes[:2]:
                    sym.perr = True
            else:
                codes[rng.randrange(len(codes))].perr = True
        elif case == 6:
            for sym in frame.symbols:
                sym.perr = False
            frame.header_abort = rng.randrange(len(ref.LENGTH_ORDER))
        for index, part in enumerate(slices):
            codes = [sym for sym in part if sym.kind == ref.SK_CODE]
            failing = [sym.perr for sym in codes]
            if failing and failing[0]:
                placed["first"] += 1
            if failing and failing[-1]:
                placed["last"] += 1
            if sum(failing) > 1:
                placed["twice"] += 1
            if any(failing) and index + 1 < len(slices) and any(sym.perr for sym in slices[index + 1]):
                placed["next_slice"] += 1
        bench.gap = rng.choice((0.0, 0.2))
        bench.ready_p = rng.choice((1.0, 0.4))
        events = await bench.run_frame(frame)
        result = bench.check_frame(frame, events)
        if frame.header_abort is None:
            assert not result.aborted
        dut._log.info("link parity case %d: %d packets, %d slices lost", case, len(bench.packets),
                      len(result.lost))
        follow = link_frame(rng, 60 + case, table_set, 3, 2, 2, max_syms=4)
        events = await bench.run_frame(follow)
        bench.check_frame(follow, events)
    dut._log.info("failing look-ups placed %s", placed)
    assert all(placed.values()), f"a parity case never came up: {placed}"


def split_slices(symbols):
    parts = [[]]
    for sym in symbols:
        parts[-1].append(sym)
        if sym.kind == ref.SK_ROW_END:
            parts.append([])
    return parts[:-1]


@cocotb.test()
async def test_link_dropped_slices(dut):
    """Slices that end early and slices of dropped MBs alone, which leave as empty slice packets."""
    bench, rng = await begin(dut, 13)
    start_watchdog(dut.clk_i, 800000)
    table_set = link_random_set(rng)
    seen = {"empty": 0, "tail": 0, "frame_empty": 0}
    for case in range(10):
        frame = link_frame(rng, 200 + case, table_set, 9, 5, 5, max_syms=6, drops=0.6, dflt=0.3)
        if case == 0:
            # a frame whose every MB is dropped
            frame.symbols = [sym if sym.kind == ref.SK_ROW_END else
                             ref.Sym(ref.SK_RAW, mcu_last=True, row=sym.row, dflt=sym.dflt)
                             for sym in frame.symbols if sym.mcu_last or sym.kind == ref.SK_ROW_END]
            seen["frame_empty"] += 1
        bench.gap = rng.choice((0.0, 0.2, 0.5))
        bench.ready_p = rng.choice((1.0, 0.7, 0.3))
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        for user, data in bench.packets[1:]:
            length = int.from_bytes(data[-8:-4], "big")
            assert length == len(data) - 16, f"frame {frame.number}: length field {length} of {len(data)} bytes"
            seen["empty"] += int(length == 0)
        for part in split_slices(frame.symbols):
            seen["tail"] += int(any(sym.kind == ref.SK_CODE for sym in part) and part[-2].kind == ref.SK_RAW
                                and part[-2].extra_len == 0 and part[-2].mcu_last)
    dut._log.info("empty slice packets %d, slices ending on dropped MBs %d", seen["empty"], seen["tail"])
    assert all(seen.values()), f"a drop case never came up: {seen}"


@cocotb.test()
async def test_link_slice_sets(dut):
    """Slices on the default set next to slices on the current set name their set and look up in it."""
    bench, rng = await begin(dut, 14)
    start_watchdog(dut.clk_i, 800000)
    table_set = link_random_set(rng)
    counts = [0, 0]
    for case in range(6):
        set_id = (17, 255, 1)[case % 3]
        frame = link_frame(rng, 300 + case, table_set, set_id, 4, 5, max_syms=8, dflt=0.5,
                           perr=0.3 if case % 2 else 0.0, rows_per_slice=rng.randint(1, 2))
        bench.gap = rng.choice((0.0, 0.3))
        bench.ready_p = rng.choice((1.0, 0.5))
        events = await bench.run_frame(frame)
        bench.check_frame(frame, events)
        for part, (_, data) in zip(split_slices(frame.symbols), bench.packets[1:]):
            want = 0 if part[0].dflt else set_id
            assert data[7] == want, f"frame {frame.number}: slice set {data[7]}, expected {want}"
            counts[int(part[0].dflt)] += 1
    dut._log.info("slices on the current set %d, on the default set %d", *counts)
    assert all(counts), f"a set never came up: {counts}"


@cocotb.test()
async def test_link_reset_mid_frame(dut):
    """Reset in mid-slice of a link frame, then a link frame whose header carries the lengths again."""
    bench, rng = await begin(dut, 12)
    start_watchdog(dut.clk_i, 400000)
    table_set = link_default_set()
    warm = link_frame(rng, 1, table_set, 0, 2, 2, max_syms=4)
    events = await bench.run_frame(warm)
    bench.check_frame(warm, events)
    for stop_after in (30, 250, 500):
        frame = link_frame(rng, 2, table_set, 0, 8, 4, rows_per_slice=1, exact=True, max_syms=20)
        bench.set_frame(frame)
        bench.events["frame_done"] = []
        bench.begin_now = True
        await bench.step()
        bench.begin_now = False
        await bench.step()
        await bench.step()
        bench.verdict_now = False
        await bench.step()
        bench.verdict_now = None
        bench.map_now = frame.left_map_value()
        bench.queue = deque(frame.symbols)
        bench.ready_p = 0.3
        for _ in range(stop_after):
            await bench.step()
        assert not bench.events["frame_done"], "frame ended before the reset"
        for _ in range(3):
            await bench.step(reset=True)
        bench.reset_pipes()
        dut.rst_ni.value = 1
        follow = link_frame(rng, 0, table_set, 0, 2, 2, max_syms=5)
        bench.ready_p = 0.6
        events = await bench.run_frame(follow)
        bench.check_frame(follow, events)
        assert follow.carry, "the first link header after a reset carries the code lengths"
