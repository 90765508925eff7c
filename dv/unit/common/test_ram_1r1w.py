import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from jv_tb import start_watchdog
from ram_bench import BACKDOOR, DEPTH, backdoor_reads, start


@cocotb.test()
async def ram_1r1w_random(dut):
    """Simultaneous random reads and writes against a dict, old data on a collision."""
    await start(dut, dut.wr_en_i, dut.rd_en_i)
    width = len(dut.wr_data_i)
    start_watchdog(dut.clk_i, 20000)
    model = {}
    expected = None
    collisions = 0
    for _ in range(8000):
        write = random.random() < 0.6
        write_address = random.randrange(DEPTH)
        data = random.getrandbits(width)
        read = bool(model) and random.random() < 0.6
        read_address = random.choice(list(model)) if read else 0
        if read and write and random.random() < 0.2:
            write_address = read_address
        dut.wr_en_i.value = int(write)
        dut.wr_addr_i.value = write_address
        dut.wr_data_i.value = data
        dut.rd_en_i.value = int(read)
        dut.rd_addr_i.value = read_address
        await ReadOnly()
        if expected is not None:
            assert int(dut.rd_data_o.value) == expected, "read data differs from the model"
        await RisingEdge(dut.clk_i)
        expected = model[read_address] if read else None
        collisions += int(read and write and read_address == write_address)
        if write:
            model[write_address] = data
    assert collisions > 100, f"only {collisions} same-address collisions"


@cocotb.test(skip=not BACKDOOR)
async def ram_1r1w_backdoor(dut):
    """Words written through mem_q read back through the read port."""
    await start(dut, dut.wr_en_i, dut.rd_en_i)
    await backdoor_reads(dut, len(dut.wr_data_i), dut.rd_en_i, dut.rd_addr_i, dut.rd_data_o)
