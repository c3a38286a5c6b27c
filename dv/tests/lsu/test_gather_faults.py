"""Load-store unit: faults of indexed loads (gathers). A SLVERR or DECERR on the
read of element a races a permission fault on a later element b: the read
error (element a) is reported. The reverse, the permission fault on the lower
element: it is reported and no element at or above it is read. A misaligned
element index. Several distances between the two elements."""

import random

import cocotb

from gather_util import write_index
from lsu_env import (CAUSE_LOAD_DECERR, CAUSE_LOAD_PERM, CAUSE_LOAD_SLVERR, CAUSE_MISALIGNED,
                     FUNCT_INDEXED, Geometry, Instr, Region)
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, run_checked, set_regions, setup

OK_LO = 0x1000  # permitted region [OK_LO, OK_HI]
OK_HI = 0x3FFF
BAD = 0x8000  # not permitted
ERR = 0x2000  # bus beats from here answer with an error


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gather_faults(dut):
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 2200)
    rd_err = {ERR + k * bb: (2 if k % 2 == 0 else 3) for k in range(16)}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=20, rd_err=rd_err)
    regions = [Region(OK_LO, OK_HI)]
    await set_regions(env, regions)
    vl = min(16, geo.vlen // 32)
    for a, b in [(0, 1), (0, 5), (2, 3), (1, vl - 1), (3, 9 % vl), (5, 6)]:
        if not a < b < vl:
            continue
        for reverse in (False, True):
            # distinct, scattered permitted addresses for the other elements
            idx = [OK_LO + 0x40 * (vl - i) + 4 * rng.randrange(4) for i in range(vl)]
            k = rng.randrange(16)
            if reverse:
                idx[a] = BAD + 0x100 * a
                idx[b] = ERR + k * bb
                exp = (CAUSE_LOAD_PERM, a)
            else:
                idx[a] = ERR + k * bb
                idx[b] = BAD + 0x100 * b
                exp = (CAUSE_LOAD_SLVERR if k % 2 == 0 else CAUSE_LOAD_DECERR, a)
            g = Instr("ld", 0, 32, 1, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
            await write_index(env, model, g)
            n_ar = len(env.ar_log)
            await run_checked(env, model, [g], regions, rd_err)
            assert g.cpl[2:] == exp, f"a={a} b={b} reverse={reverse}: {g.cpl}, expected {exp}"
            read = {x for x, _, _ in env.ar_log[n_ar:]}
            lowest = min(a, b) if reverse else b
            for i in range(lowest, vl):
                assert idx[i] not in read, f"element {i} at {idx[i]:#x} read after the fault"
            for i in range(0, a):
                assert idx[i] in read, f"element {i} below the fault not read"
    # misaligned element index, below a read error
    idx = [OK_LO + 8 * i for i in range(vl)]
    idx[1] += 2
    idx[3] = ERR
    g = Instr("ld", 0, 32, 1, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
    await write_index(env, model, g)
    await run_checked(env, model, [g], regions, rd_err)
    assert g.cpl[2:] == (CAUSE_MISALIGNED, 1), g.cpl
    await check_state(env, model, sub)
