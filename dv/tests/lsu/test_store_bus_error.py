"""Load-store unit: B error on a committed store: one BUS_ERROR report with host tag and seq."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from lsu_env import CAUSE_STORE_DECERR, CAUSE_STORE_SLVERR, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_store_bus_error(dut):
    """B error on a committed store: one BUS_ERROR report with host tag and seq."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 300)
    bb = geo.bb
    wr_err = {0x1000 + bb: 2, 0x1000 + 9 * bb: 2, 0x5000: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, wr_err=wr_err)
    st1 = Instr("st", 16, 64, 8, 8 * geo.vlen // 64, 0x1000)  # two erroring bursts
    st2 = Instr("st", 24, 32, 1, 4, 0x5000 + 4)
    st3 = Instr("st", 24, 32, 1, 4, 0x6000)
    for s in (st1, st2, st3):
        await env.issue(s)
    assert await env.wait_all(), "stores did not finish"
    await ClockCycles(dut.clk, 10)
    exp = [(0x1000 + st1.seq, st1.seq, CAUSE_STORE_SLVERR),
           (0x1000 + st2.seq, st2.seq, CAUSE_STORE_DECERR)]
    assert env.berrs == exp, f"bus errors {env.berrs} expected {exp}"
    assert not env.errors, env.errors[:5]
