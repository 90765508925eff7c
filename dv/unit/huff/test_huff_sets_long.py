import cocotb

from test_huff_sets import COUNT_LIMIT, run_saturation


@cocotb.test()
async def test_hist_saturation(dut):
    """A luma DC count driven from zero past 2^24 - 1 by events stops there and enters the build with
    weight 2^24, and the next builds from the same bank start from zero."""
    await run_saturation(dut, preload=False, cycle_limit=2 * COUNT_LIMIT + 1_000_000)
