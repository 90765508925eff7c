import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from jv_tb import record_metric, start_clock_and_reset, start_watchdog

DEPTH = int(os.environ["FIFO_DEPTH"])


async def run_traffic(dut, words, push_chance, pop_chance):
    width = len(dut.in_data_i)
    model = deque()
    sent = 0
    received = 0
    full_seen = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    await start_clock_and_reset(dut)
    start_watchdog(dut.clk_i, 40 * words + 1000)

    while received < words:
        # drive inputs for this cycle
        in_valid = sent < words and random.random() < push_chance
        in_data = random.getrandbits(width)
        out_ready = random.random() < pop_chance
        dut.in_valid_i.value = int(in_valid)
        dut.in_data_i.value = in_data
        dut.out_ready_i.value = int(out_ready)

        await ReadOnly()
        count = int(dut.count_o.value)
        in_ready = bool(dut.in_ready_o.value)
        out_valid = bool(dut.out_valid_o.value)
        assert count == len(model), f"count_o {count}, expected {len(model)}"
        assert in_ready == (len(model) < DEPTH), f"in_ready_o {in_ready} with {len(model)} stored"
        if not model:
            assert not out_valid, "out_valid_o high while empty"
        if out_valid:
            assert int(dut.out_data_o.value) == model[0], "out_data_o differs from the oldest word"
        full_seen += int(not in_ready)

        await RisingEdge(dut.clk_i)
        if out_valid and out_ready:
            model.popleft()
            received += 1
        if in_valid and in_ready:
            model.append(in_data)
            sent += 1
    return full_seen


@cocotb.test()
async def fifo_order_random_backpressure(dut):
    """Random push and pop against a Python queue."""
    full_cycles = await run_traffic(dut, 2000, 0.6, 0.5)
    assert full_cycles > 0, "the test never filled the FIFO"


@cocotb.test()
async def fifo_streaming(dut):
    """Push and pop every cycle; a steady stream must pass at one word per cycle."""
    words = 500
    mask = (1 << len(dut.in_data_i)) - 1
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 1
    await start_clock_and_reset(dut)
    start_watchdog(dut.clk_i, 4 * words + 100)
    sent = 0
    received = 0
    first = None
    cycle = 0
    while received < words:
        dut.in_valid_i.value = int(sent < words)
        dut.in_data_i.value = sent & mask
        await ReadOnly()
        accepted = sent < words and bool(dut.in_ready_o.value)
        delivered = bool(dut.out_valid_o.value)
        if delivered:
            assert int(dut.out_data_o.value) == received & mask, "stream out of order"
        await RisingEdge(dut.clk_i)
        cycle += 1
        sent += int(accepted)
        if delivered:
            first = cycle if first is None else first
            received += 1
    # a one-entry FIFO is full after each push, so it passes every other cycle
    target = 1.0 if DEPTH > 1 else 0.5
    rate = round(words / (cycle - first + 1), 3)
    name = f"fifo_{DEPTH}x{len(dut.in_data_i)}_stream_rate"
    record_metric(name, rate, "words/cycle", target)
    assert rate >= target, f"output rate {rate} words per cycle"
