"""ogv_fifo and ogv_fifo_ram: random push, pop and flush against a deque.

Only legal requests are made (the bound checker stops the simulation on an
illegal one). Every cycle the outputs are compared with the model: empty_o,
full_o, count_o, and rdata_o whenever the model holds an entry.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_util import start_clock_and_reset

N_CYCLES = 4000


@cocotb.test()
async def test_fifo(dut):
    depth = int(dut.DEPTH.value)
    width = len(dut.wdata_i)
    rng = random.Random(depth * 131 + width)
    dut.flush_i.value = 0
    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.wdata_i.value = 0
    await start_clock_and_reset(dut, dut.clk, dut.rst_ni)
    model = deque()
    pushes = pops = 0
    op = (False, False, False, 0)  # flush, push, pop, data driven last cycle
    for cyc in range(N_CYCLES):
        await RisingEdge(dut.clk)
        flush, push, pop, data = op
        if flush:
            model.clear()
        else:
            if pop:
                model.popleft()
                pops += 1
            if push:
                model.append(data)
                pushes += 1
        await ReadOnly()
        assert int(dut.empty_o.value) == (len(model) == 0), f"cycle {cyc}: empty_o"
        assert int(dut.full_o.value) == (len(model) == depth), f"cycle {cyc}: full_o"
        assert int(dut.count_o.value) == len(model), f"cycle {cyc}: count_o"
        if model:
            assert int(dut.rdata_o.value) == model[0], f"cycle {cyc}: head data"
        await FallingEdge(dut.clk)
        # phases bias the traffic so the queue is seen full, empty and in between
        phase = (cyc // 300) % 3
        p_push = (0.8, 0.5, 0.25)[phase]
        p_pop = (0.25, 0.5, 0.8)[phase]
        flush = rng.random() < 0.005
        push = (len(model) < depth) and rng.random() < p_push
        pop = bool(model) and rng.random() < p_pop
        data = rng.getrandbits(width)
        dut.flush_i.value = int(flush)
        dut.push_i.value = int(push)
        dut.pop_i.value = int(pop)
        dut.wdata_i.value = data
        op = (flush, push, pop, data)
    assert pushes > N_CYCLES // 6 and pops > N_CYCLES // 6
