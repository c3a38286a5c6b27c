"""Load-store unit: a read error and an access fault in one load: the lower
element wins; at the same element the permission fault comes first."""

import random

import cocotb

from lsu_env import CAUSE_LOAD_PERM, CAUSE_LOAD_SLVERR, FUNCT_STRIDED, Geometry, Instr, Region
from lsu_tb import CONFIG, SEED, check_state, run_checked, set_regions, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_fault_race(dut):
    """Strided (gather-like) load with a SLVERR on element 2's beat and an MPU
    fault on element 5 (SLVERR, element 2); the reverse (permission fault,
    element 2, element 5 never read); a unit-stride element that spans two bus
    beats with a SLVERR in the first and forbidden bytes in the second
    (permission fault on that element)."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 1600)
    lim = 0x1000 + 5 * 0x40 - 1  # region 0 ends before element 5 of the first load
    rd_err = {0x1000 + 2 * 0x40: 2,   # element 2 of the first load
              0x2000 + 5 * 0x40: 2,   # element 5 of the second
              lim + 1 - bb: 2}        # last permitted beat of region 0
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=15, rd_err=rd_err)
    regions = [Region(0x0000, lim), Region(0x2000, 0x2000 + 2 * 0x40 - 1)]
    await set_regions(env, regions)
    g1 = Instr("ld", 0, 32, 1, 8, 0x1000, funct=FUNCT_STRIDED, stride=0x40)
    await run_checked(env, model, [g1], regions, rd_err)
    assert g1.cpl[2:] == (CAUSE_LOAD_SLVERR, 2), g1.cpl
    g2 = Instr("ld", 8, 32, 1, 8, 0x2000, funct=FUNCT_STRIDED, stride=0x40)
    n_ar = len(env.ar_log)
    await run_checked(env, model, [g2], regions, rd_err)
    assert g2.cpl[2:] == (CAUSE_LOAD_PERM, 2), g2.cpl
    got = sorted(x for x, _, _ in env.ar_log[n_ar:])
    exp = sorted({(0x2000 + i * 0x40) // bb * bb for i in range(2)})
    assert got == exp, f"second load read {[hex(x) for x in got]}"
    # element 0 spans the last permitted beat (SLVERR) and a forbidden one
    span = Instr("ld", 0, 64, 1, 2, lim + 1 - 4)
    n_ar = len(env.ar_log)
    await run_checked(env, model, [span], regions, rd_err)
    assert span.cpl[2:] == (CAUSE_LOAD_PERM, 0), span.cpl
    got = sorted(x for x, _, _ in env.ar_log[n_ar:])
    assert got == [lim + 1 - bb], f"spanning load read {[hex(x) for x in got]}"
    await check_state(env, model, sub)
