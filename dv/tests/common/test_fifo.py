"""ogv_fifo and ogv_fifo_ram: random push, pop and flush against a deque.

Only legal requests are made (the bound checker stops the simulation on an
illegal one). Every cycle the outputs are compared with the model: empty_o,
full_o, count_o, and rdata_o whenever the model holds an entry. On the
ogv_cells_tb harness every FIFO variant runs in turn on the shared clock.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_util import iterations, start_clock_and_reset, variants

N_CYCLES = iterations(full=4000, ci=1200)


def idle(p):
    p.flush_i.value = 0
    p.push_i.value = 0
    p.pop_i.value = 0
    p.wdata_i.value = 0


async def run_fifo(name, p, clk, depth, width):
    assert len(p.wdata_i) == width, f"{name}: wdata_i is {len(p.wdata_i)} bits, not {width}"
    rng = random.Random(depth * 131 + width)
    model = deque()
    pushes = pops = 0
    op = (False, False, False, 0)  # flush, push, pop, data driven last cycle
    for cyc in range(N_CYCLES):
        await RisingEdge(clk)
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
        assert int(p.empty_o.value) == (len(model) == 0), f"{name} cycle {cyc}: empty_o"
        assert int(p.full_o.value) == (len(model) == depth), f"{name} cycle {cyc}: full_o"
        assert int(p.count_o.value) == len(model), f"{name} cycle {cyc}: count_o"
        if model:
            assert int(p.rdata_o.value) == model[0], f"{name} cycle {cyc}: head data"
        await FallingEdge(clk)
        # phases bias the traffic so the queue is seen full, empty and in between
        phase = (cyc // 300) % 3
        p_push = (0.8, 0.5, 0.25)[phase]
        p_pop = (0.25, 0.5, 0.8)[phase]
        flush = rng.random() < 0.005
        push = (len(model) < depth) and rng.random() < p_push
        pop = bool(model) and rng.random() < p_pop
        data = rng.getrandbits(width)
        p.flush_i.value = int(flush)
        p.push_i.value = int(push)
        p.pop_i.value = int(pop)
        p.wdata_i.value = data
        op = (flush, push, pop, data)
    await RisingEdge(clk)
    await FallingEdge(clk)
    idle(p)
    assert pushes > N_CYCLES // 6 and pops > N_CYCLES // 6, f"{name}: too little traffic"


@cocotb.test()
async def test_fifo(dut):
    cells = variants(dut, "fifo", {"DEPTH": None})
    harness = cells[0][0] != "top"
    clk = dut.fifo_clk if harness else dut.clk
    rst_n = dut.fifo_rst_ni if harness else dut.rst_ni
    for _, p, _ in cells:
        idle(p)
    await start_clock_and_reset(dut, clk, rst_n)
    for name, p, params in cells:
        width = params["WIDTH"] if harness else len(p.wdata_i)
        await run_fifo(name, p, clk, params["DEPTH"], width)
