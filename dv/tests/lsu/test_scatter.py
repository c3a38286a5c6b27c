"""Load-store unit: random indexed stores (scatters) with duplicate,
descending and 4 KB-spanning indexes (of two elements with one address the
later one is left in memory), mixed with gathers, unit-stride loads and
stores that follow them (loads wait for an older scatter), under AXI
back-pressure and random VRF-port grants; scatters are released only at
commit (a held commit keeps AW idle)."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from gather_util import grant_noise, run_index_batches, write_index
from lsu_env import FUNCT_INDEXED, Geometry, Instr, random_access, random_gather
from lsu_tb import CONFIG, MEM_SIZE, SEED, TEST_TIMEOUT_US, backpressure, check_state, setup


def random_scatter(rng, geo, sew):
    g = random_gather(rng, geo, MEM_SIZE, 8, 16, sew=sew)
    if rng.random() < 0.3 and g.vl > 1:
        # many elements to few addresses: the later element must win
        few = rng.sample(g.idx, min(3, len(g.idx)))
        g.idx = [rng.choice(few) for _ in g.idx]
    return Instr("st", g.vd, g.sew, g.lmul, g.vl, 0, funct=FUNCT_INDEXED, vs2=g.vs2, idx=g.idx)


def pick(geo):
    """One instruction of a batch: a scatter, a gather, a unit-stride load
    (v0..v7: scatter data is read from v8..v15) or a unit-stride store."""
    def make(rng, sew):
        r = rng.random()
        if r < 0.5:
            return random_scatter(rng, geo, sew)
        if r < 0.7:
            return random_gather(rng, geo, MEM_SIZE, 0, 16, sew=sew)
        if r < 0.85:
            ld = random_access(rng, geo, "ld", MEM_SIZE, 0, max_lmul=4)
            ld.vd %= 8
            return ld
        return random_access(rng, geo, "st", MEM_SIZE, 8)
    return make


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_scatter(dut):
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2400)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.write_if.aw_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.write_if.b_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.2))
    stop = [False]
    cocotb.start_soon(grant_noise(dut, rng, stop))
    n = int(os.environ.get("LSU_NRAND", "120")) // 3
    await run_index_batches(env, model, rng, pick(geo), n // 4)
    stop[0] = True
    await check_state(env, model, sub)

    # release at commit: a completed scatter does not reach AW before commit
    s = Instr("st", 8, 32, 1, 4, 0, funct=FUNCT_INDEXED, vs2=16, idx=[0x100, 0x2000, 0x100, 8])
    await write_index(env, model, s)
    env.commit_enable = False
    n_aw = len(env.aw_log)
    await env.issue(s)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if s.cpl is not None:
            break
    assert s.cpl == (0, 0, 0, 0), s.cpl
    await ClockCycles(dut.clk, 30)
    assert len(env.aw_log) == n_aw, "scatter reached AW before its commit"
    env.commit_enable = True
    assert await env.wait_all()
    model.store(s)
    assert [a for a, _ in env.aw_log[n_aw:]] == [0x100, 0x2000, 0x100, 8]
    await check_state(env, model, sub)
