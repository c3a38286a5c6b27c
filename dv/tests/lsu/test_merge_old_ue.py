"""Load-store unit: ``ld_wr.old_ue`` of the load write path (load-store unit
chapter, VRF write; writeback chapter: old_ue; register file chapter: a read
reports every lane word of the beat).

Every register write of a load is sampled with its ``old_ue``. The bench's
expectation, from the access geometry alone: the lane word holding the
load's last register byte, when the load covers only part of it, is the
tail and is merged, so its beat is read once through ``ld_rd``; that
write's ``old_ue`` is the set of lanes the read returned uncorrectable
(``ue`` of any lane of the beat), every other write's is zero. The load
completes MCHECK ECC_UE exactly when the tail lane word is uncorrectable,
else OK. Directed loads first (damage on the tail lane, the tail lane and
others, other lanes of the tail beat only, a beat written whole, a load
with no tail, a strided load with a tail), then random unit-stride and
strided loads with damage on a random beat of the group and random lanes.
The register file is checked against the byte model at the end."""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from lsu_env import CAUSE_ECC_UE, FUNCT_STRIDED, FUNCT_UNIT, Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, restore_group, setup

NRAND = 40


def tail_of(geo, model, ins):
    """(slot, lane) of the load's tail lane word (the one holding its last
    register byte, covered only in part), or None when it has none."""
    written = set()
    for r, _ in model.elements(ins):
        written.update(range(r.start, r.stop))
    last = max(written)
    word = last // 8
    if all(b in written for b in range(word * 8, word * 8 + 8)):
        return None
    return last // geo.bb, (last % geo.bb) // 8


async def watch(dut, log):
    """Every granted load write: (slot, old_ue)."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.ld_wr_fire.value):
            log.append((int(dut.ld_wr_slot.value), int(dut.ld_wr_old_ue.value)))


async def one(dut, env, model, geo, ins, ue_beat, ue_lanes, label, writes):
    """Runs ins with ue_lanes uncorrectable on beat ue_beat of its group
    (None: no damage) and checks its writes' old_ue and its completion."""
    g = ins.vd * geo.bpr
    tail = tail_of(geo, model, ins)
    ue_slot = g + ue_beat if ue_beat is not None else None
    exp_mark = {}
    if tail is not None and ue_slot == tail[0]:
        exp_mark[tail[0]] = ue_lanes
    exp_mcheck = tail is not None and ue_slot == tail[0] and (ue_lanes >> tail[1] & 1) == 1
    dut.ue_en.value = int(ue_slot is not None)
    dut.ue_slot.value = ue_slot if ue_slot is not None else 0
    dut.ue_lanes.value = ue_lanes if ue_slot is not None else 0
    n0 = len(writes)
    await env.issue(ins)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if ins.cpl is not None:
            break
    assert ins.cpl is not None, f"{label}: {ins}: no completion"
    await ClockCycles(dut.clk, 2)
    mine = writes[n0:]
    dut._log.info("%s: %s, tail %s, damage beat %s lanes %#x: writes %s, completion %s", label,
                  ins, tail, ue_beat, ue_lanes, [(s, f"{m:#x}") for s, m in mine], ins.cpl)
    group = range(g, g + ins.lmul * geo.bpr)
    assert all(s in group for s, _ in mine), f"{label}: a write outside the group: {mine}"
    if tail is not None:
        assert any(s == tail[0] for s, _ in mine), f"{label}: no write of the tail slot {tail[0]}"
    for s, m in mine:
        exp = exp_mark.get(s, 0)
        assert m == exp, (f"{label}: write of slot {s}: old_ue {m:#x}, expected {exp:#x} (tail "
                          f"{tail}, damaged slot {ue_slot} lanes {ue_lanes:#x})")
    if exp_mcheck:
        assert ins.cpl[1:3] == (1, CAUSE_ECC_UE), f"{label}: completion {ins.cpl}, expected MCHECK"
        env.flush_req = True
        await ClockCycles(dut.clk, 3)
        await restore_group(env, model, ins)
    else:
        assert ins.cpl[:2] == (0, 0), f"{label}: completion {ins.cpl}, expected OK"
        assert await env.wait_all(), f"{label}: the load did not commit"
        model.load(ins)
    dut.ue_en.value = 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US * 2, timeout_unit="us")
async def test_merge_old_ue(dut):
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2100)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    writes = []
    cocotb.start_soon(watch(dut, writes))
    nl = geo.nlanes
    full = (1 << nl) - 1
    # 12 bytes at SEW 32 in the main configuration (lane 0 whole, lane 1 the
    # tail), 4 bytes in the one-lane configuration (lane 0 the tail)
    vl = 3 if nl > 1 else 1
    part = 1 if nl > 1 else 0
    cases = [
        ("tail lane", Instr("ld", 4, 32, 1, vl, 0x1004), 0, 1 << part),
        ("tail lane and others", Instr("ld", 4, 32, 1, vl, 0x1104), 0, full),
        ("a beat written whole", Instr("ld", 8, 32, 2, geo.bb // 4 * 2 + 1, 0x1204), 0, full),
        ("no tail", Instr("ld", 8, 32, 2, geo.bb // 4 + 2, 0x1300), 1, full),
        ("strided, tail lane", Instr("ld", 12, 16, 1, 3, 0x1400, FUNCT_STRIDED, stride=6), 0,
         1),
        ("no damage", Instr("ld", 4, 32, 1, vl, 0x1500), None, 0),
    ]
    if nl > 1:
        cases.insert(2, ("other lanes of the tail beat", Instr("ld", 4, 32, 1, vl, 0x1104), 0,
                         full & ~(1 << part)))
    for label, ins, beat, lanes in cases:
        await one(dut, env, model, geo, ins, beat, lanes, label, writes)
    n_mark = 0
    for k in range(NRAND):
        sew = rng.choice([8, 16, 32, 64])
        lmul = rng.choice([1, 2, 4])
        vlmax = lmul * geo.vlen // sew
        vl = rng.randrange(1, vlmax + 1)
        vd = rng.choice([v for v in range(0, 32, lmul) if v + lmul <= 32])
        if rng.random() < 0.3:
            esz = sew // 8
            # strided elements aligned (a misaligned one faults)
            ins = Instr("ld", vd, sew, lmul, vl, rng.randrange(0x2000, 0x8000) & -esz,
                        FUNCT_STRIDED, stride=esz * rng.choice([-3, 2, 5]))
        else:
            ins = Instr("ld", vd, sew, lmul, vl, rng.randrange(0x2000, 0x8000), FUNCT_UNIT)
        tail = tail_of(geo, model, ins)
        if tail is not None and rng.random() < 0.6:
            beat = tail[0] - vd * geo.bpr  # damage on the merged beat
        else:
            beat = rng.randrange(lmul * geo.bpr)
        lanes = rng.randrange(1, full + 1)
        n_mark += int(tail is not None and beat == tail[0] - vd * geo.bpr)
        await one(dut, env, model, geo, ins, beat, lanes, f"random {k}", writes)
    dut._log.info("random loads: %d with damage on the merged beat", n_mark)
    assert n_mark >= NRAND // 4, f"bench error: only {n_mark} random loads damage the merge"
    await check_state(env, model, sub)
