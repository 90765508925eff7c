import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer


@cocotb.test()
async def rst_sync_release(dut):
    """Assertion is immediate, release follows the second rising edge."""
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.rst_no.value == 0, "reset output released while the input is low"

    for trial in range(3):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.rst_no.value == 0, "released after one edge"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.rst_no.value == 1, "not released after two edges"

        # assert away from the clock edge
        await FallingEdge(dut.clk_i)
        await Timer(250 * (trial + 1), unit="ps")
        dut.rst_ni.value = 0
        await ReadOnly()
        assert dut.rst_no.value == 0, "assertion waited for the clock"
