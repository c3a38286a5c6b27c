"""Random traffic against the report model: reads on every port with
completion-queue tags (one tag per FMA pipe and cycle), allocations in
queue order (and handshakes without valid or ready), shared requests held
under contention whose orphan bit rises while held, instruction and load
writes with double-bit injections, saves, restore writes of random words
(some lanes uncorrectable) with random marks to put back (rst_mark_we,
rst_mark) and restore reports (hb_ue). The harness checks
every cycle the ecc_ue report (valid, lane, sub), read data and status,
grants, write events, and old_rep after every save and restore write
against UeReportModel. Two phases of 3,000 cycles on the fixed seed: moderate
traffic, then dense traffic with more orphans, allocations and restores."""

import cocotb

from vrf_report_harness import ReportHarness


def _tag(h):
    return h.tags[h.rng.randrange(h.geo.cq_depth)]


def _slot(h, bank=None):
    """Damaged slots are chosen more often than others."""
    bad = sorted({s for s, _ in h.model.err})
    if bank is not None:
        bad = [s for s in bad if s & 1 == bank]
    if bad and h.rng.random() < 0.4:
        return h.rng.choice(bad)
    return h.random_slot(bank)


def _plan(h, p):
    """The plan of one random cycle; p: the probabilities."""
    geo, rng = h.geo, h.rng
    plan = {}
    r = rng.random()
    if r < p["alloc"]:
        h.alloc_plan(plan, h.next_idx)
        h.next_idx = (h.next_idx + 1) % geo.cq_depth
    elif r < p["alloc"] + 0.02:
        tag = h.tags[h.next_idx] ^ (1 << 4)
        plan["alloc_hs"] = rng.choice([(1, 0, tag), (0, 1, tag)])
    # A restore write: no armed injection, and no writer requests its bank
    # (the load writer's held request included).
    rst_bank = None
    held_bank = None if h.ld_held is None else h.ld_held[0] & 1
    if h.inj_armed is None and rng.random() < p["rst"]:
        rst_bank = rng.choice([b for b in (0, 1) if b != held_bank])
        ue = [l for l in range(geo.nlanes) if rng.random() < 0.4]
        h.restore_plan(plan, _slot(h, rst_bank), ue)
    for pipe in range(geo.nfma):
        bank = h.fma_bank(pipe)
        if bank is None:
            bank_rd, bank_wr = rng.getrandbits(1), rng.getrandbits(1)
        else:
            bank_rd = bank_wr = bank
        if rng.random() < p["rd"]:
            tag = _tag(h)
            for k in range(geo.NREAD_FMA):
                if rng.random() < 0.6:
                    port = pipe * geo.NREAD_FMA + k
                    plan.setdefault("fma_rd", {})[port] = (_slot(h, bank_rd), tag, 0)
        if bank_wr != rst_bank and rng.random() < p["wr"]:
            plan.setdefault("fma_wr", {})[pipe] = h.random_write(h.random_slot(bank_wr))
    orphan = []
    for c in range(geo.NSH):
        if h.sh_held[c] is None:
            if rng.random() < p["sh"]:
                h.sh_read(plan, c, _slot(h), _tag(h))
        elif not h.sh_orphan[c] and rng.random() < p["orphan"]:
            orphan.append(c)
    if orphan:
        plan["sh_orphan"] = orphan
    if h.ld_held is None and rng.random() < p["ld"]:
        bank = None if rst_bank is None else 1 - rst_bank
        plan["ld_wr"] = h.random_write(h.random_slot(bank))
    if rst_bank is None and rng.random() < p["inj"]:
        plan["inj"] = (rng.randrange(geo.nlanes), h.flip2())
    if rng.random() < p["hb"]:
        plan["hb_ue"] = rng.randrange(geo.nlanes)
    return plan


async def _run(h, cycles, **p):
    for i in range(cycles):
        if i % 200 == 0:
            h.hb_save = h.rng.getrandbits(h.geo.MAX_CQ)
        await h.step(_plan(h, p))


@cocotb.test()
async def test_vrf_ue_report_random(dut):
    h = ReportHarness(dut)
    await h.start()
    await h.reset()
    await h.allocate_all()
    await _run(h, 3000, alloc=0.08, rd=0.5, sh=0.3, orphan=0.3, wr=0.4, ld=0.3, inj=0.08,
               rst=0.02, hb=0.01)
    await _run(h, 3000, alloc=0.25, rd=0.9, sh=0.7, orphan=0.5, wr=0.6, ld=0.5, inj=0.12,
               rst=0.04, hb=0.04)
    await h.settle()
    s = h.stats
    dut._log.info("ue_report_random: %s; reports formed %d, most pending %d, restore "
                  "writes over marks %d", dict(s), h.rm.formed, h.rm.max_pending,
                  sum(1 for r in h.rst_reps if r[3]))
    assert s["ecc_ue_reports"] == len(h.reports) == h.rm.formed
    assert s["ecc_ue_reports"] >= 500, "too few reports"
    assert s["tagged_ue_reads"] >= 3 * s["ecc_ue_reports"], "too few reads of reported tags"
    assert s["orphan_ue_reads"] >= 200, "too few orphaned damaged reads"
    assert s["restores"] >= 100 and sum(1 for r in h.rst_reps if r[3]) >= 20
    assert s["saves"] >= 1000 and s["saves_marked"] >= 100
    assert h.rm.max_pending >= 2, "no report waited behind another"
