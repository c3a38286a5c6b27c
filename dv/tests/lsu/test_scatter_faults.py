"""Load-store unit: faults of indexed stores (scatters). A permission fault
or a misaligned element traps at the lowest faulting element (the model's
element order) and the scatter writes nothing; B errors on a committed
scatter give one BUS_ERROR report with its host tag and sequence number; a
later scatter and a unit-stride store still reach memory."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from gather_util import write_index
from lsu_env import (CAUSE_MISALIGNED, CAUSE_STORE_DECERR, CAUSE_STORE_PERM, CAUSE_STORE_SLVERR,
                     FUNCT_INDEXED, Geometry, Instr, Region)
from lsu_tb import (CONFIG, SEED, TEST_TIMEOUT_US, check_state, mem_image, run_checked,
                    set_regions, setup)

OK_LO, OK_HI = 0x1000, 0x3FFF
BAD = 0x8000


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_scatter_faults(dut):
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 2500)
    wr_err = {0x3000: 2, 0x3000 + bb: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, wr_err=wr_err)
    regions = [Region(OK_LO, OK_HI), Region(0xC000, 0xCFFF, rd=True, wr=False)]
    await set_regions(env, regions)
    vl = min(8, geo.vlen // 32)
    for f in range(vl):
        for cause in (CAUSE_STORE_PERM, CAUSE_MISALIGNED):
            idx = [OK_LO + 0x40 * (vl - i) for i in range(vl)]
            if cause == CAUSE_STORE_PERM:
                idx[f] = rng.choice([BAD + 4 * f, 0xC000 + 0x10 * f])  # outside or read-only
            else:
                idx[f] += 2
            if f + 1 < vl:
                idx[f + 1] = BAD  # a later fault does not hide the lower one
            s = Instr("st", 8, 32, 1, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
            await write_index(env, model, s)
            before = mem_image(sub)
            n_aw = len(env.aw_log)
            await run_checked(env, model, [s], regions)
            assert s.cpl[2:] == (cause, f), f"element {f}: {s.cpl}, expected {(cause, f)}"
            assert len(env.aw_log) == n_aw, "a faulted scatter reached AW"
            assert mem_image(sub) == before, "a faulted scatter wrote memory"
    # B errors after commit: one report per scatter
    idx = [0x3000 + 4, 0x1000, 0x3000 + bb + 8, 0x1100][:vl]
    s1 = Instr("st", 8, 32, 1, len(idx), 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
    await write_index(env, model, s1)
    await run_checked(env, model, [s1], regions)
    s2 = Instr("st", 8, 32, 1, 2, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx[1:3])
    await write_index(env, model, s2)
    u = Instr("st", 8, 32, 1, 2, 0x1200)
    await run_checked(env, model, [s2, u], regions)
    await ClockCycles(dut.clk, 20)
    # s1 meets SLVERR (and, where its element falls there, DECERR later): one
    # report with the first error; s2 meets DECERR where 0x3000 + bb + 8 is
    # in the error map's second beat (the edge-inference configuration)
    exp = [(0x1000 + s1.seq, s1.seq, CAUSE_STORE_SLVERR)]
    if (0x3000 + bb + 8) // bb * bb == 0x3000 + bb and len(idx) > 2:
        exp.append((0x1000 + s2.seq, s2.seq, CAUSE_STORE_DECERR))
    assert env.berrs == exp, f"bus errors {env.berrs} expected {exp}"
    await check_state(env, model, sub)
