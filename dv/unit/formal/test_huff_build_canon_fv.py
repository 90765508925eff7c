import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from jv_tb import start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
CYCLES = int(os.environ.get("CANON_CYCLES", "4000"))

MAX_LEN = 16
SYM_W = 8
MAX_LEAVES = 163
# BITS leaves the pseudo-symbol out, which keeps one 16-bit slot free
KRAFT_MAX = (1 << MAX_LEN) - 1


def kraft(bits):
    return sum(count << (MAX_LEN - 1 - k) for k, count in enumerate(bits))


def complete_code(rng, leaves):
    """Lengths of a random complete prefix code with the given number of leaves."""
    lengths = [1, 1]
    while len(lengths) < leaves:
        index = rng.randrange(len(lengths))
        if lengths[index] < MAX_LEN:
            length = lengths.pop(index) + 1
            lengths += [length, length]
    return lengths


def random_bits(rng):
    """BITS that the builder can hand over: a complete code less its longest leaf, or less."""
    style = rng.random()
    if style < 0.1:
        # one real symbol beside the pseudo-symbol
        bits = [0] * MAX_LEN
        bits[0] = 1
        return bits
    lengths = complete_code(rng, rng.randrange(2, MAX_LEAVES + 1))
    lengths.sort()
    lengths.pop()
    if style > 0.8:
        # fewer symbols than the code has room for
        for _ in range(rng.randrange(1, 8)):
            if len(lengths) > 1:
                lengths.pop(rng.randrange(len(lengths)))
    bits = [lengths.count(k) for k in range(1, MAX_LEN + 1)]
    assert sum(bits) <= MAX_LEAVES and kraft(bits) <= KRAFT_MAX
    return bits


def word(bits):
    value = 0
    for k, count in enumerate(bits):
        value |= count << (k * SYM_W)
    return value


@cocotb.test()
async def test_canon_random(dut):
    """Random legal BITS, back to back and with gaps, garbage on the idle inputs."""
    rng = random.Random(SEED)
    dut.rst_ni.value = 0
    dut.start_i.value = 0
    dut.bits_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    start_watchdog(dut.clk_i, CYCLES + 1000)

    builds = finished = 0
    held = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        finished += int(dut.finished_q.value)
        if int(dut.running_q.value):
            dut.start_i.value = 0
            dut.bits_i.value = held
        elif rng.random() < 0.5:
            held = word(random_bits(rng))
            dut.start_i.value = 1
            dut.bits_i.value = held
            builds += 1
        else:
            dut.start_i.value = 0
            dut.bits_i.value = rng.getrandbits(MAX_LEN * SYM_W)

    dut._log.info("canonical stimulus: %d builds started, %d finished", builds, finished)
    assert finished >= 100, f"only {finished} builds finished, too few to exercise the harness"
