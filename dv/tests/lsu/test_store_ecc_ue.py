"""Load-store unit: an uncorrectable store-data word: MCHECK ECC_UE, never reaches AXI."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import CAUSE_ECC_UE, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, run_program, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_store_ecc_ue(dut):
    """An uncorrectable store-data word: MCHECK ECC_UE, never reaches AXI."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 900)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    dut.ue_en.value = 1
    dut.ue_slot.value = 16 * geo.bpr + 1
    st = Instr("st", 16, 32, 1, geo.vlen // 32, 0x1000)
    await env.issue(st)
    for _ in range(100):
        await RisingEdge(dut.clk)
        if st.cpl is not None:
            break
    assert st.cpl is not None and st.cpl[1] == 1 and st.cpl[2] == CAUSE_ECC_UE, st.cpl
    env.flush_req = True
    await ClockCycles(dut.clk, 50)
    assert env.aw_log == [], "a store with an uncorrectable data word reached AXI"
    dut.ue_en.value = 0
    st2 = Instr("st", 16, 32, 1, geo.vlen // 32, 0x1000)
    await run_program(env, model, [st2])
    await check_state(env, model, sub)
