"""Small helpers shared by the cocotb testbenches."""

import json
import operator
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from runner import WATCHDOG_TAG


COMPARE = {
    ">=": operator.ge,
    "<=": operator.le,
    "==": operator.eq,
    ">": operator.gt,
    "<": operator.lt,
}


class WatchdogError(Exception):
    """Raised when a test exceeds its cycle budget."""


def record_metric(name, value, unit="", target=None, compare=">="):
    """Append a measured value to the run's metrics file and return whether it met its target."""
    met = None if target is None else bool(COMPARE[compare](value, target))
    row = {
        "name": name,
        "value": value,
        "unit": unit,
        "target": target,
        "compare": compare,
        "met": met,
    }
    path = os.environ.get("JV_METRICS")
    if path:
        with open(path, "a") as handle:
            handle.write(json.dumps(row) + "\n")
    cocotb.log.info("metric %s = %s %s", name, value, unit)
    return met


async def watchdog(clock, cycles):
    """Fail the test after a number of clock cycles; the mutant runner looks for the tag."""
    await ClockCycles(clock, cycles)
    raise WatchdogError(f"{WATCHDOG_TAG}: no completion within {cycles} cycles")


def start_watchdog(clock, cycles):
    return cocotb.start_soon(watchdog(clock, cycles))


async def start_clock_and_reset(dut, period_ns=2, reset_cycles=4, clock=None, reset=None):
    """Drive clk_i and pulse rst_ni low, leaving the design out of reset after a rising edge."""
    clock = clock if clock is not None else dut.clk_i
    reset = reset if reset is not None else dut.rst_ni
    reset.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(clock, period_ns, unit="ns").start())
    await ClockCycles(clock, reset_cycles)
    reset.value = 1
    await RisingEdge(clock)
