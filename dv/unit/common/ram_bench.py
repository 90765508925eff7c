import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

DEPTH = int(os.environ["RAM_DEPTH"])
BACKDOOR = os.environ.get("RAM_BACKDOOR", "1") == "1"


async def start(dut, *enables):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for enable in enables:
        enable.value = 0
    await RisingEdge(dut.clk_i)


async def backdoor_reads(dut, width, enable, address, data):
    """Random words written through mem_q, then up to 64 of them read through the port; returns the words."""
    values = {index: random.getrandbits(width) for index in range(DEPTH)}
    for index, value in values.items():
        dut.mem_q[index].value = value
    await RisingEdge(dut.clk_i)
    for index in random.sample(range(DEPTH), min(DEPTH, 64)):
        enable.value = 1
        address.value = index
        await RisingEdge(dut.clk_i)
        enable.value = 0
        await ReadOnly()
        assert int(data.value) == values[index]
        await RisingEdge(dut.clk_i)
    return values
