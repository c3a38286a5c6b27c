"""Load-store unit: an uncorrectable old value in the tail merge of a load makes
the load MCHECK (ECC_UE); an error in a lane that is not merged does not."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import CAUSE_ECC_UE, Geometry, Instr
from lsu_tb import CONFIG, SEED, check_state, restore_group, run_program, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_merge_ue(dut):
    """A load whose last lane word is partial reads that word's old value: an
    uncorrectable error in it gives MCHECK ECC_UE; an error marked on a lane
    that is written whole (or not at all) is never read and changes nothing."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2000)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    nl = geo.nlanes
    # 12 bytes: lane 0 whole, lane 1 partial (one lane: 4 bytes, lane 0 partial)
    vl = 3 if nl > 1 else 1
    part = 1 if nl > 1 else 0
    ld = Instr("ld", 4, 32, 1, vl, 0x1004)
    dut.ue_en.value = 1
    dut.ue_slot.value = 4 * geo.bpr
    dut.ue_lanes.value = 1 << part
    await env.issue(ld)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if ld.cpl is not None:
            break
    assert ld.cpl is not None and ld.cpl[1:3] == (1, CAUSE_ECC_UE), ld.cpl
    env.flush_req = True
    await ClockCycles(dut.clk, 3)
    await restore_group(env, model, ld)
    # error on lanes that are not merged: a whole-lane load, or lanes past VL
    dut.ue_lanes.value = ((1 << nl) - 1) & ~(1 << part) if nl > 1 else 1
    ld2 = Instr("ld", 4, 32, 1, vl if nl > 1 else 2, 0x1004)
    await run_program(env, model, [ld2])
    dut.ue_en.value = 0
    await check_state(env, model, sub)
