import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from jv_tb import start_watchdog

DEPTH = int(os.environ["RAM_DEPTH"])
BACKDOOR = os.environ.get("RAM_BACKDOOR", "1") == "1"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.en_i.value = 0
    dut.we_i.value = 0
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def ram_1p_random(dut):
    """Random reads and writes against a dict, rdata_o held between reads."""
    await start(dut)
    width = len(dut.wdata_i)
    start_watchdog(dut.clk_i, 20000)
    model = {}
    expected = None
    reads = 0
    for _ in range(8000):
        enable = random.random() < 0.8
        write = random.random() < 0.5
        address = random.randrange(DEPTH)
        if enable and not write and address not in model:
            write = True
        data = random.getrandbits(width)
        dut.en_i.value = int(enable)
        dut.we_i.value = int(write)
        dut.addr_i.value = address
        dut.wdata_i.value = data
        await ReadOnly()
        if expected is not None:
            assert int(dut.rdata_o.value) == expected, "read data differs from the model"
        await RisingEdge(dut.clk_i)
        if enable and write:
            model[address] = data
        elif enable:
            expected = model[address]
            reads += 1
    assert reads > 1000


@cocotb.test(skip=not BACKDOOR)
async def ram_1p_backdoor(dut):
    """Words written through mem_q read back through the port, and the reverse."""
    await start(dut)
    width = len(dut.wdata_i)
    values = {address: random.getrandbits(width) for address in range(DEPTH)}
    for address, value in values.items():
        dut.mem_q[address].value = value
    await RisingEdge(dut.clk_i)
    for address in random.sample(range(DEPTH), min(DEPTH, 64)):
        dut.en_i.value = 1
        dut.we_i.value = 0
        dut.addr_i.value = address
        await RisingEdge(dut.clk_i)
        dut.en_i.value = 0
        await ReadOnly()
        assert int(dut.rdata_o.value) == values[address]
        await RisingEdge(dut.clk_i)
    dut.en_i.value = 1
    dut.we_i.value = 1
    dut.addr_i.value = DEPTH - 1
    dut.wdata_i.value = values[0]
    await RisingEdge(dut.clk_i)
    dut.en_i.value = 0
    await RisingEdge(dut.clk_i)
    assert int(dut.mem_q[DEPTH - 1].value) == values[0]
