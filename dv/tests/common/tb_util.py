"""Clock, reset and parameter access shared by the common-cell tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge


async def start_clock_and_reset(dut, clk, rst_n, period_ns=10, cycles=3):
    """Start clk and hold the active-low synchronous reset for a few cycles."""
    cocotb.start_soon(Clock(clk, period_ns, unit="ns").start())
    rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    rst_n.value = 1


def param(dut, name, default):
    """Value of a top-level parameter as seen by the simulator."""
    try:
        return int(getattr(dut, name).value)
    except AttributeError:
        return default
