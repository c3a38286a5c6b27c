"""Load-store unit: an uncorrectable word in the second beat of an index group:
the gather and the scatter complete MCHECK ECC_UE (element 0); the scatter
never reaches AW; the same accesses with the error gone complete OK."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from gather_util import write_index
from lsu_env import CAUSE_ECC_UE, FUNCT_INDEXED, Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, run_program, setup


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_index_ue(dut):
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2600)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    vl = 2 * geo.bb // 4  # two index beats of FP32 offsets
    idx = [0x1000 + 0x40 * i for i in range(vl)]
    for kind in ("ld", "st"):
        ins = Instr(kind, 8, 32, 2, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
        await write_index(env, model, ins)
        dut.ue_en.value = 1
        dut.ue_slot.value = 16 * geo.bpr + 1
        n_aw = len(env.aw_log)
        await env.issue(ins)
        for _ in range(300):
            await RisingEdge(dut.clk)
            if ins.cpl is not None:
                break
        assert ins.cpl == (0, 1, CAUSE_ECC_UE, 0), f"{kind}: {ins.cpl}"
        env.flush_req = True
        await ClockCycles(dut.clk, 50)
        assert len(env.aw_log) == n_aw, "a scatter with an uncorrectable index reached AXI"
        dut.ue_en.value = 0
        if kind == "ld":
            # the machine-checked gather's destination is unspecified: restore it
            first = ins.vd * geo.bpr
            for s in range(first, first + 2 * geo.bpr):
                await env.vrf_write(s, model.vrf[s * geo.bb:(s + 1) * geo.bb])
        again = Instr(kind, 8, 32, 2, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
        await run_program(env, model, [again])
    await check_state(env, model, sub)
