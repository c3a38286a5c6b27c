"""Cycle watchdog of the unit benches.

start(clk, limit, what) runs a task that counts rising edges of clk; when the
test has not ended after `limit` cycles the task raises CycleLimit, which
fails the running test (cocotb fails a test when one of its tasks raises).
A hang is then a failed test with its own result, not a simulation stopped
from outside. The limit is in cycles of the bench's clock, so the verdict
does not depend on the speed of the machine.
"""

import cocotb
from cocotb.triggers import ClockCycles


class CycleLimit(Exception):
    """The test ran past its cycle limit (a hang)."""


def start(clk, limit, what):
    """Starts the watchdog of the running test; returns its task."""

    async def watch():
        await ClockCycles(clk, limit)
        raise CycleLimit(f"{what}: test still running after {limit} cycles of "
                         f"{clk._name} (cycle watchdog)")

    return cocotb.start_soon(watch())
