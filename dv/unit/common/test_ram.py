import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from jv_tb import start_watchdog
from ram_bench import BACKDOOR, DEPTH, backdoor_reads, start


@cocotb.test()
async def ram_1p_random(dut):
    """Random reads and writes against a dict, rdata_o held between reads."""
    await start(dut, dut.en_i, dut.we_i)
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
    await start(dut, dut.en_i, dut.we_i)
    values = await backdoor_reads(dut, len(dut.wdata_i), dut.en_i, dut.addr_i, dut.rdata_o)
    dut.en_i.value = 1
    dut.we_i.value = 1
    dut.addr_i.value = DEPTH - 1
    dut.wdata_i.value = values[0]
    await RisingEdge(dut.clk_i)
    dut.en_i.value = 0
    await RisingEdge(dut.clk_i)
    assert int(dut.mem_q[DEPTH - 1].value) == values[0]
