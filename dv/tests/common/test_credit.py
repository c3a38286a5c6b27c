"""ogv_credit against a Python counter with legal random take and give.

On the ogv_cells_tb harness every counter variant runs in turn on the shared
clock.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_util import iterations, start_clock_and_reset, variants

N_CYCLES = iterations(full=3000, ci=1000)


async def run_credit(name, p, clk, cmax, init):
    rng = random.Random(cmax * 3 + init)
    count = init
    seen_zero = seen_max = False
    for cyc in range(N_CYCLES):
        await ReadOnly()
        assert int(p.count_o.value) == count, f"{name} cycle {cyc}: count"
        assert int(p.avail_o.value) == (count > 0), f"{name} cycle {cyc}: avail"
        seen_zero |= count == 0
        seen_max |= count == cmax
        await FallingEdge(clk)
        bias = 0.7 if (cyc // 200) % 2 else 0.3
        take = count > 0 and rng.random() < bias
        give = (count < cmax or take) and rng.random() < 1 - bias
        p.take_i.value = int(take)
        p.give_i.value = int(give)
        await RisingEdge(clk)
        count += int(give) - int(take)
    await FallingEdge(clk)
    p.take_i.value = 0
    p.give_i.value = 0
    assert seen_zero and seen_max, f"{name}: count never reached 0 and MAX"


@cocotb.test()
async def test_credit(dut):
    cells = variants(dut, "credit", {"MAX": None, "INIT": None})
    harness = cells[0][0] != "top"
    clk = dut.credit_clk if harness else dut.clk
    rst_n = dut.credit_rst_ni if harness else dut.rst_ni
    for _, p, _ in cells:
        p.take_i.value = 0
        p.give_i.value = 0
    await start_clock_and_reset(dut, clk, rst_n)
    for name, p, params in cells:
        await run_credit(name, p, clk, params["MAX"], params["INIT"])
