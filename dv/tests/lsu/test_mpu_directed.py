"""Load-store unit: MPU permission faults are precise (lowest element), every
element is checked before its burst, no byte of a faulting bus beat is read."""

import random

import cocotb

from lsu_env import FUNCT_STRIDED, Geometry, Instr, Region, access_fault
from lsu_tb import CONFIG, SEED, check_state, run_checked, set_regions, setup, TEST_TIMEOUT_US


def permitted(b, regions, store):
    on = [r for r in regions if r.en]
    return not on or any(r.base <= b <= r.limit and (r.wr if store else r.rd) for r in on)


def expected_beats(ins, regions, bb):
    """Bus beats a faulting load reads: those holding bytes of the elements
    below the faulting one, up to the first bus beat that holds an accessed
    byte that is not permitted (that beat and later ones are never read)."""
    esz = ins.sew // 8
    _, elem = access_fault(ins, regions, bb)
    beats = sorted({(a + k) // bb for a in ins.elem_addrs()[:elem + 1] for k in range(esz)})
    stop = min((a + k) // bb for a in ins.elem_addrs()[elem:elem + 1] for k in range(esz)
               if not permitted(a + k, regions, False))
    return {b for b in beats if b < stop} if ins.funct != FUNCT_STRIDED else \
        {(a + k) // bb for a in ins.elem_addrs()[:elem] for k in range(esz)}


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_mpu_directed(dut):
    """Two regions (read-write and read-only): accesses inside, across both,
    past the limit, into the read-only region with a store, an element that
    spans the two regions, strided elements; then all regions disabled."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 1400)
    env, model, sub = await setup(dut, geo, rng)
    regions = [Region(0x1000, 0x1FFF), Region(0x2000, 0x20FF, wr=False)]
    await set_regions(env, regions)
    vl16 = 8 * geo.vlen // 16
    prog = [
        Instr("ld", 0, 32, 1, geo.vlen // 32, 0x1F00),                  # inside region 0
        Instr("ld", 8, 32, 2, 16, 0x1FF0),                              # across both regions
        Instr("st", 16, 32, 2, 16, 0x1FF0),                             # element 4 read-only
        Instr("ld", 0, 64, 1, 2, 0x20FC),                               # element 0 past the limit
        Instr("ld", 8, 16, 8, vl16, 0x20C1),                            # element 31 past the limit
        Instr("ld", 0, 32, 1, 4, 0x1E00, funct=FUNCT_STRIDED, stride=0x100),  # element 3
        Instr("st", 24, 32, 1, 4, 0x2000),                              # read-only: element 0
        Instr("ld", 0, 64, 1, 1, 0x1FFC),                               # element spans both
        Instr("st", 24, 64, 1, 3, 0x1008, funct=FUNCT_STRIDED, stride=-8),  # element 2
        Instr("ld", 8, 32, 1, 2, 0x0F00),                               # no region: element 0
        Instr("st", 16, 16, 1, 5, 0x1800),                              # inside region 0
    ]
    n_fault = 0
    for ins in prog:
        n_ar = len(env.ar_log)
        n_aw = len(env.aw_log)
        faulted = await run_checked(env, model, [ins], regions)
        if not faulted:
            continue
        n_fault += 1
        if ins.kind == "ld":
            got = {a // bb + j for a, n, _ in env.ar_log[n_ar:] for j in range(n)}
            exp = expected_beats(ins, regions, bb)
            assert got == exp, f"{ins}: bus beats {sorted(got)} read, expected {sorted(exp)}"
        assert len(env.aw_log) == n_aw, f"{ins}: a faulted store reached AW"
    assert n_fault == 7, f"{n_fault} faults"
    # no region enabled: every access is permitted
    await set_regions(env, [Region(r.base, r.limit, en=False) for r in regions])
    await run_checked(env, model, [Instr("ld", 0, 32, 1, 4, 0x5000),
                                   Instr("st", 16, 32, 1, 4, 0x2000)], [])
    await check_state(env, model, sub)
