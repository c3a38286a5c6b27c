"""Load-store unit: a function above indexed completes illegal; VL = 0 completes at once."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from gather_util import write_index
from lsu_env import CAUSE_ILLEGAL, FUNCT_INDEXED, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, run_program, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_unsupported_and_empty(dut):
    """A function above indexed completes illegal; VL = 0 completes at once."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 500)
    env, model, sub = await setup(dut, geo, rng)
    a = Instr("ld", 0, 32, 1, 0, 0x100)
    b = Instr("st", 16, 32, 1, 0, 0x100)
    await env.issue(a)
    await env.issue(b)
    assert await env.wait_all()
    assert a.cpl == (0, 0, 0, 0) and b.cpl == (0, 0, 0, 0), (a.cpl, b.cpl)
    # indexed accesses of length zero complete at once and do not hold a
    # later indexed access
    z = [Instr("ld", 0, 32, 1, 0, 0x100, funct=FUNCT_INDEXED, vs2=16, idx=[]),
         Instr("st", 16, 32, 1, 0, 0x100, funct=FUNCT_INDEXED, vs2=16, idx=[])]
    for x in z:
        await env.issue(x)
    assert await env.wait_all()
    assert [x.cpl for x in z] == [(0, 0, 0, 0)] * 2, [x.cpl for x in z]
    s = Instr("st", 16, 32, 1, 2, 0x100, funct=FUNCT_INDEXED, vs2=24, idx=[0x200, 0x100])
    await write_index(env, model, s)
    await run_program(env, model, [s])
    n_ar, n_aw = len(env.ar_log), len(env.aw_log)
    c = Instr("st", 16, 32, 1, 4, 0x100, funct=FUNCT_INDEXED + 1)
    await env.issue(c)
    for _ in range(50):
        await RisingEdge(dut.clk)
    assert c.cpl == (1, 0, CAUSE_ILLEGAL, 0), c.cpl
    assert n_ar == 0 and n_aw == 2, (env.ar_log, env.aw_log)
    assert len(env.ar_log) == n_ar and len(env.aw_log) == n_aw
    await check_state(env, model, sub)
