import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import huff_ref
from jv_tb import start_watchdog

SEED = int(os.environ.get("JV_SEED", "1"))
MAX_LEN = 16
SYM_W = 8
CODE_W = 16
BASE_W = 17


def field(word, width, index):
    return (word >> (index * width)) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def run_canon(dut, bits):
    word = 0
    for k, count in enumerate(bits):
        word |= count << (k * SYM_W)
    dut.bits_i.value = word
    dut.start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.start_i.value = 0
    for _ in range(MAX_LEN + 4):
        await ReadOnly()
        if int(dut.done_o.value):
            break
        await RisingEdge(dut.clk_i)
    else:
        raise AssertionError("canonical stage did not finish")
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    first_word = int(dut.first_o.value)
    base_word = int(dut.base_o.value)
    count_word = int(dut.count_o.value)
    first = [field(first_word, CODE_W, k) for k in range(MAX_LEN)]
    base = [signed(field(base_word, BASE_W, k), BASE_W) for k in range(MAX_LEN)]
    count = [field(count_word, SYM_W, k) for k in range(MAX_LEN)]
    await RisingEdge(dut.clk_i)
    return first, count, base


def random_bits(rng):
    """BITS of a random complete code with one free all-ones slot, up to 162 symbols."""
    while True:
        lengths = [1, 1]
        target = rng.randrange(2, 163)
        while len(lengths) < target + 1:
            index = rng.randrange(len(lengths))
            if lengths[index] < MAX_LEN:
                length = lengths.pop(index) + 1
                lengths += [length, length]
        if len(lengths) == target + 1:
            break
    lengths.sort()
    lengths.pop()
    return [lengths.count(k) for k in range(1, MAX_LEN + 1)]


@cocotb.test()
async def test_canon_first_codes(dut):
    """BITS 0, 2, 1, 3, 3, 2 give first codes 0, 0, 4, 10, 26, 58, and random sets match the model."""
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.start_i.value = 0
    dut.bits_i.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    start_watchdog(dut.clk_i, 50_000)

    bits = [0, 2, 1, 3, 3, 2] + [0] * 10
    first, count, base = await run_canon(dut, bits)
    assert first[:6] == [0, 0, 4, 10, 26, 58], f"first codes {first[:6]}"
    model_first, model_count, model_base = huff_ref.canonical(bits)
    assert base[:6] == model_base[:6], f"bases {base[:6]}, model {model_base[:6]}"
    assert count[:6] == model_count[:6], f"running counts {count[:6]}, model {model_count[:6]}"
    dut._log.info("first codes %s, bases %s", first[:6], base[:6])

    rng = random.Random(SEED * 11 + 9)
    for trial in range(200):
        bits = random_bits(rng)
        first, count, base = await run_canon(dut, bits)
        model_first, model_count, model_base = huff_ref.canonical(bits)
        assert first == model_first, f"trial {trial} BITS {bits}: first {first}, model {model_first}"
        assert base == model_base, f"trial {trial} BITS {bits}: base {base}, model {model_base}"
        assert count == model_count, f"trial {trial}: counts {count}, model {model_count}"
