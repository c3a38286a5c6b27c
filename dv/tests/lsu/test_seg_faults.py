"""Load-store unit: faults of segmented and fault-only-first accesses. MPU
permission faults, SLVERR and DECERR on the first and on a later segment of
segmented loads (trap, element = the segment of the lowest faulting
element), misaligned strided segments, store permission faults; an MPU fault
racing a read error on a lower segment; fault-only-first loads (NF 1 to 8)
that trim at a later segment (OK, result = the trimmed VL, the elements at
and above it not written, the reads past the fault drained) and that trap
on segment 0. The latency subordinate (read errors by bus beat) reorders
bursts of different IDs. Memory and register file against the model."""

import random

import cocotb

from lsu_env import Geometry, Region
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, set_regions, setup
from seg_util import SegInstr, run_seg_checked, random_seg

GAP_LO, GAP_HI = 0x6000, 0x6FFF  # not permitted
FB = 0x9FF4  # region 1 ends before this byte (inside a bus beat)


@cocotb.test(timeout_time=TEST_TIMEOUT_US * 2, timeout_unit="us")
async def test_seg_faults(dut):
    """Faults and trims of segmented and fault-only-first accesses."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 2400)
    rd_err = {}
    for k in range(12):  # read-error beats in 0x2000..0x5000
        a = 0x2000 + 0x400 * k + rng.randrange(0x300)
        rd_err[a - a % bb] = 2 if k % 2 else 3
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=12, rd_err=rd_err)
    regions = [Region(0x0000, GAP_LO - 1), Region(GAP_HI + 1, FB - 1),
               Region(0xA000, 0xFFFF)][:2 if CONFIG == 1 else 3]
    if CONFIG == 1:  # two regions: the second one reaches the end of the area
        regions[1] = Region(GAP_HI + 1, 0xFFFF)
    await set_regions(env, regions)
    prog = []
    for k in range(60 if CONFIG == 0 else 100):  # CONFIG 1 lacks the byte-region case
        nf = 1 + k % 8
        fof = int(k % 3 != 2)
        kind = "st" if k % 7 == 6 else "ld"
        if nf == 1 and not fof:
            nf = 2
        if kind == "st":
            fof = 0
        vd_base = 0 if kind == "ld" else 16
        ins = random_seg(rng, geo, kind, 0x1000, 0x5800, vd_base, nf=nf,
                         strided=False if fof else None, fof=fof)
        r = k % 4
        if r == 0:    # run into the gap (MPU)
            shift = GAP_LO - (ins.addr + ins.nbytes) + rng.randrange(1, ins.nbytes + 1)
            ins.addr += shift
        elif r == 1 and CONFIG == 0:  # run into the byte region 1 does not permit
            ins.addr = FB - rng.randrange(1, ins.nbytes + 1)
            if ins.funct != 0:
                ins.addr -= ins.addr % (ins.sew // 8)
        prog.append(ins)
    # an MPU fault racing a read error on a lower segment (NF 4, SEW 32)
    race_beat = GAP_LO - 3 * bb
    rd_err[race_beat] = 2
    # (VL 16 where VLMAX allows it, else VLMAX with the base moved up so that
    # the access still reaches the gap above the read error)
    race_vl = min(16, 2 * geo.vlen // 32)
    race_addr = GAP_LO - (0xB8 if race_vl == 16 else 0x58)
    race = SegInstr("ld", 0, 32, 2, race_vl, race_addr, 4).set_span(geo)
    prog.append(race)
    seen = await run_seg_checked(env, model, prog, regions, rd_err)
    kinds = {"trim": 0, "trap": 0, "ok": 0}
    for ins, cpl, res in seen:
        if cpl[0]:
            kinds["trap"] += 1
        elif isinstance(ins, SegInstr) and ins.fof and ins.applied_vl < ins.vl:
            kinds["trim"] += 1
        else:
            kinds["ok"] += 1
    dut._log.info(f"segmented faults: {kinds}")
    assert kinds["trim"] >= 5 and kinds["trap"] >= 5, kinds
    assert race.cpl[2] in (6, 7) and race.cpl[3] == ((race_beat - race.addr) // 4) // 4, \
        race.cpl
    await check_state(env, model, sub)
