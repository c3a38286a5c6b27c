"""Load-store unit: a function above indexed completes illegal; VL = 0 completes at once."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from lsu_env import CAUSE_ILLEGAL, FUNCT_INDEXED, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, TEST_TIMEOUT_US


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
    c = Instr("st", 16, 32, 1, 4, 0x100, funct=FUNCT_INDEXED + 1)
    await env.issue(c)
    for _ in range(50):
        await RisingEdge(dut.clk)
    assert c.cpl == (1, 0, CAUSE_ILLEGAL, 0), c.cpl
    assert env.ar_log == [] and env.aw_log == []
    await check_state(env, model, sub)
