"""Load-store unit: a flush drops uncommitted stores and drains reads; reset
under traffic leaves the unit idle."""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from lsu_env import Geometry, Instr, random_access
from lsu_tb import CONFIG, SEED, setup, run_program, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_flush_and_reset(dut):
    """Flush drops uncommitted stores, drains reads; reset under traffic leaves it idle."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 600)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=30)
    env.commit_enable = False
    st = Instr("st", 16, 32, 8, 8 * geo.vlen // 32, 0x1000)
    ld = Instr("ld", 0, 32, 8, 8 * geo.vlen // 32, 0x2003)
    await env.issue(st)
    await env.issue(ld)
    await ClockCycles(dut.clk, 20)
    env.flush_req = True
    await ClockCycles(dut.clk, 200)
    assert env.aw_log == [], "a flushed store reached AXI"
    await ReadOnly()
    assert int(dut.lsu_wr_idle.value) == 1
    await RisingEdge(dut.clk)
    # the unit works after the flush
    env.commit_enable = True
    ld2 = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x2003)
    st2 = Instr("st", 24, 16, 1, 7, 0x3001)
    await run_program(env, model, [ld2, st2])
    await check_state(env, model, sub)
    # reset in the middle of traffic
    prog = [random_access(rng, geo, k, 0x3000, 0 if k == "ld" else 16)
            for k in ["ld", "st"] * 4]
    for ins in prog:
        await env.issue(ins)
    await ClockCycles(dut.clk, 15)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk, 150)
    await ReadOnly()
    for sig in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "ld_cpl_valid",
                "st_cpl_valid", "berr_valid"):
        assert int(getattr(dut, sig).value) == 0, f"{sig} active after reset"
    assert int(dut.lsu_wr_idle.value) == 1
