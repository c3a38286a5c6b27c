"""Clock, reset, parameter access and run mode shared by the common-cell tests.

A test runs either on its own top level (a cell or a cell harness, in the
full runs: parameters read from the top) or on the ogv_cells_tb harness,
where every parameter variant and every cell harness has its own ports named
<variant>_<port>. run.py names the variants of each cell and harness there
in OGV_CELLS_VARIANTS (JSON: cell -> list of [variant, parameters]) and the
run mode in OGV_COMMON_MODE.
"""

import json
import os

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


def ci_mode():
    """True in the CI mode (fewer random iterations), False in the full runs."""
    mode = os.environ.get("OGV_COMMON_MODE", "full")
    if mode not in ("ci", "full"):
        raise ValueError(f"OGV_COMMON_MODE must be ci or full, not {mode!r}")
    return mode == "ci"


def iterations(full, ci):
    """Random iteration count of the run mode."""
    return ci if ci_mode() else full


class Ports:
    """The ports of one cell instance: p.push_i is dut.<prefix>push_i."""

    def __init__(self, dut, prefix=""):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        return getattr(self._dut, self._prefix + name)

    def has(self, name):
        return hasattr(self._dut, self._prefix + name)


def variants(dut, cell, names):
    """[(variant, Ports, parameters)] under test for `cell`.

    On the harness: the variants run.py lists for the cell, parameters from
    that list. On a cell top: one entry with the parameters `names` (name ->
    default, None for a required one) read from the top.
    """
    table = os.environ.get("OGV_CELLS_VARIANTS")
    if table:
        entries = json.loads(table).get(cell)
        if not entries:
            raise RuntimeError(f"no harness variant of {cell} listed")
        return [(v, Ports(dut, v + "_"), params) for v, params in entries]
    params = {}
    for n, default in names.items():
        params[n] = param(dut, n, default)
        if params[n] is None:
            raise RuntimeError(f"parameter {n} not visible on the top level")
    return [("top", Ports(dut), params)]


def harness_ports(dut, group):
    """Ports of a cell harness (comb, arb, sync): on ogv_cells_tb its
    <group>_<port> ports, otherwise the top's own."""
    cells = variants(dut, group, {})
    if len(cells) != 1:
        raise RuntimeError(f"{group}: one harness instance expected, {len(cells)} listed")
    return cells[0][1]
