import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from jv_tb import start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
CYCLES = int(os.environ.get("PACK_CYCLES", "12000"))

SK_CODE, SK_ROW_END, SK_ABORT, SK_RAW = range(4)
SYM_FIELDS = (("kind", 2), ("table_id", 3), ("symbol", 8), ("extra", 16), ("extra_len", 5),
              ("mcu_last", 1), ("slice_last", 1), ("frame_last", 1))
SYM_BITS = sum(width for _, width in SYM_FIELDS)
EXTRA_W = 16
CODE_W = 16

# cycles after a frame's last symbol until the packer is empty and every report is in
SETTLE = 64


def pack(values, rng):
    word = 0
    for name, width in SYM_FIELDS:
        value = values[name] if name in values else rng.getrandbits(width)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def symbol(rng, kind, **flags):
    extra_len = rng.choice([0, rng.randrange(EXTRA_W + 1), EXTRA_W])
    values = {
        "kind": kind,
        "table_id": rng.randrange(4),
        "symbol": rng.getrandbits(8),
        "extra": rng.getrandbits(16),
        "extra_len": extra_len,
        "mcu_last": flags.get("mcu_last", 0),
        "slice_last": flags.get("slice_last", 0),
        "frame_last": flags.get("frame_last", 0),
    }
    return values


def frame_stream(rng):
    """Symbols of one frame as jv_sym orders them: MCUs, each row closed by SK_ROW_END."""
    rows = rng.randint(1, 3)
    stream = []
    for row in range(rows):
        for _ in range(rng.randint(1, 3)):
            count = rng.randint(1, 6)
            for index in range(count):
                kind = SK_RAW if rng.random() < 0.1 else SK_CODE
                stream.append(symbol(rng, kind, mcu_last=int(index == count - 1)))
        last = row == rows - 1
        slice_last = int(last or rng.random() < 0.5)
        stream.append(symbol(rng, SK_ROW_END, slice_last=slice_last, frame_last=int(last)))
    return deque(stream)


@cocotb.test()
async def test_pack_random(dut):
    """Random frames with stalls, closed output, parity aborts and back-to-back symbols."""
    rng = random.Random(SEED)
    assert len(dut.sym_i) == SYM_BITS, "jv_sym_t layout differs from the test's"
    for name in ("frame_begin_i", "frame_num_i", "open_i", "room_i", "sym_valid_i", "sym_i",
                 "lk_code_i", "lk_perr_i"):
        getattr(dut, name).value = 0
    dut.lk_len_i.value = 1
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    start_watchdog(dut.clk_i, CYCLES + 1000)

    counts = {"frames": 0, "symbols": 0, "aborts": 0, "groups": 0, "mcus": 0}
    stream = deque()
    pending = None
    waiting = 0
    was_aborted = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        aborted = int(dut.aborted.value)
        counts["aborts"] += int(aborted and not was_aborted)
        was_aborted = aborted

        # a parity abort replaces the rest of the frame by one SK_ABORT, as jv_sym does
        if aborted and stream and pending is None and rng.random() < 0.5:
            stream = deque([symbol(rng, SK_ABORT)])

        # next frame once the packer has drained and reported every mcu
        begin = 0
        if pending is None and not stream:
            quiet = (not int(dut.busy.value) and int(dut.open_q.value) == 0 and
                     int(dut.reports_due_q.value) == 0)
            if quiet and rng.random() < 0.3:
                begin = 1
                waiting = 0
                stream = frame_stream(rng)
                counts["frames"] += 1
            elif not quiet:
                waiting += 1
        assert waiting <= SETTLE, "the packer did not drain after the frame's last symbol"
        dut.frame_begin_i.value = begin
        dut.frame_num_i.value = rng.getrandbits(16)

        # symbols, held while stalled, none in the cycle of a frame start
        if pending is None and stream and not begin and rng.random() < 0.8:
            pending = stream.popleft()
            if pending["kind"] == SK_ABORT and not aborted:
                stream.appendleft(pending)
                pending = None
        offered = pending is not None
        dut.sym_valid_i.value = int(offered)
        dut.sym_i.value = pack(pending if offered else symbol(rng, rng.randrange(4)), rng)
        dut.open_i.value = int(rng.random() < 0.9)
        dut.room_i.value = int(rng.random() < 0.8)

        # look-ups, any legal length, rare parity errors
        dut.lk_code_i.value = rng.getrandbits(CODE_W)
        dut.lk_len_i.value = rng.randint(1, CODE_W)
        dut.lk_perr_i.value = int(rng.random() < 0.004)

        # handshake at the coming edge, from the settled inputs
        await ReadOnly()
        if offered and int(dut.sym_ready.value):
            pending = None
            counts["symbols"] += 1
        counts["groups"] += int(dut.grp_valid.value)
        counts["mcus"] += int(dut.mcu_done.value)

    dut._log.info("packer stimulus: %s", counts)
    minimum = {"frames": 50, "symbols": 2000, "groups": 500, "mcus": 300, "aborts": 3}
    short = {name: counts[name] for name, least in minimum.items() if counts[name] < least}
    assert not short, f"stimulus too thin to exercise the harness: {short}"
