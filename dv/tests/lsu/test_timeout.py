"""Load-store unit: a read never answered: one timeout report and an MCHECK completion."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import CAUSE_AXI_TIMEOUT, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, run_program, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_timeout(dut):
    """A read never answered: one timeout report and an MCHECK completion."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 400)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, hang={0x2000})
    dut.axi_timeout.value = 200
    ld = Instr("ld", 0, 32, 1, geo.vlen // 32, 0x2000)
    ld_ok = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x4000)
    await env.issue(ld)
    await env.issue(ld_ok)
    for _ in range(600):
        await RisingEdge(dut.clk)
    assert ld.cpl is not None and ld.cpl[1] == 1 and ld.cpl[2] == CAUSE_AXI_TIMEOUT, ld.cpl
    # loads are written in program order: the younger load waits for the flush
    # that the machine check causes
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    env.flush_req = True
    await ClockCycles(dut.clk, 5)
    ld_new = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x4000)
    await run_program(env, model, [ld_new])
    await ClockCycles(dut.clk, 300)
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    await check_state(env, model, sub)
