"""ogv_credit against a Python counter with legal random take and give."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_util import start_clock_and_reset

N_CYCLES = 3000


@cocotb.test()
async def test_credit(dut):
    cmax = int(dut.MAX.value)
    init = int(dut.INIT.value)
    rng = random.Random(cmax * 3 + init)
    dut.take_i.value = 0
    dut.give_i.value = 0
    await start_clock_and_reset(dut, dut.clk, dut.rst_ni)
    count = init
    seen_zero = seen_max = False
    for cyc in range(N_CYCLES):
        await ReadOnly()
        assert int(dut.count_o.value) == count, f"cycle {cyc}: count"
        assert int(dut.avail_o.value) == (count > 0), f"cycle {cyc}: avail"
        seen_zero |= count == 0
        seen_max |= count == cmax
        await FallingEdge(dut.clk)
        bias = 0.7 if (cyc // 200) % 2 else 0.3
        take = count > 0 and rng.random() < bias
        give = (count < cmax or take) and rng.random() < 1 - bias
        dut.take_i.value = int(take)
        dut.give_i.value = int(give)
        await RisingEdge(dut.clk)
        count += int(give) - int(take)
    assert seen_zero and seen_max
