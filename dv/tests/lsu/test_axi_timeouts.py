"""Load-store unit: AXI timeouts: an AR never accepted and a write response
never returned each give one timeout report; the load completes MCHECK."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import CAUSE_AXI_TIMEOUT, Geometry, Instr
from lsu_tb import CONFIG, SEED, check_state, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_axi_timeouts(dut):
    """AXI_TIMEOUT 150: (1) ARREADY held low: the waiting AR counts, one report,
    MCHECK; after the flush the AR is accepted and its data drained; (2) a
    store whose B never comes: one report, the store itself completed OK at
    its data; (3) the unit still loads correctly."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1800)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, b_hang={0x3000})
    dut.axi_timeout.value = 150
    dut.m_axi_arready.value = 0
    ld = Instr("ld", 0, 32, 1, geo.vlen // 32, 0x2000)
    await env.issue(ld)
    for _ in range(400):
        await RisingEdge(dut.clk)
        if ld.cpl is not None:
            break
    assert ld.cpl is not None and ld.cpl[1:3] == (1, CAUSE_AXI_TIMEOUT), ld.cpl
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    env.flush_req = True
    await ClockCycles(dut.clk, 3)
    dut.m_axi_arready.value = 1
    await ClockCycles(dut.clk, 60)
    assert len(env.ar_log) == 1, "the waiting AR was not sent after the flush"
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    st = Instr("st", 16, 32, 1, 4, 0x3000)
    await env.issue(st)
    for _ in range(400):
        await RisingEdge(dut.clk)
    assert st.cpl == (0, 0, 0, 0), st.cpl
    assert env.tmo_reports == 2, f"{env.tmo_reports} timeout reports after the lost B"
    await ClockCycles(dut.clk, 300)
    assert env.tmo_reports == 2, "a lost write response reported twice"
    model.store(st)
    ld2 = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x4000)
    await env.issue(ld2)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if ld2.cpl is not None:
            break
    assert ld2.cpl == (0, 0, 0, 0), ld2.cpl
    model.load(ld2)
    await ClockCycles(dut.clk, 5)
    assert env.errors == [], env.errors[:5]
    # the hung store's data was written; the VRF holds the new load
    await check_state(env, model, sub)
