"""ECC_UE reports are counted, not cycles: several reports formed in one
cycle are emitted in consecutive cycles, the first in C2 of its read with
the lowest uncorrectable lane of that cycle's sources, the others after it;
a new report never waits behind pending ones.

Directed cases on double-bit errors in random lanes of random slots, each
checked by the harness against its report model every cycle (valid, lane,
sub) and here against the cycles and lanes the case intends:
  two tags' first damaged reads in one cycle (two reports, C2 and C2 + 1,
  both with the cycle's lowest lane); as many tags as one cycle can read
  (one per FMA pipe and one per bank's shared port: that many reports in
  consecutive cycles); such a burst followed in the next cycle by another
  tag's first damaged read (its report in its own C2, then the pending ones
  with its info); one tag on two ports with another tag (two); a tag that
  has reported reading beside another tag's first read (one); a scrubber
  walk read that finds a damaged word in the cycle of an FMA read of
  another damaged word (two reports, sub 0), and a walk read alone (one,
  sub 1); a restore report (hb_ue) in the C1 cycle of a first damaged
  read (two), and alone (one)."""

import cocotb

from vrf_report_harness import ReportHarness

SCRUB_INTERVAL = 16


def _slot(h, bank, avoid=()):
    s = 2 * h.rng.randrange(h.geo.nslot // 2) + bank
    while s in avoid:
        s = 2 * h.rng.randrange(h.geo.nslot // 2) + bank
    return s


def _lanes(h, lo=0):
    nl = h.geo.nlanes
    lo = min(lo, nl - 1)
    return sorted(h.rng.sample(range(lo, nl), h.rng.randint(1, nl - lo)))


async def _step(h, plan):
    await h.step(plan)
    assert all(s is None for s in h.sh_held), "shared read not granted in its cycle"


async def _damaged(h, banks, avoid=(), lo=0, lane0=False):
    """Damaged words in the given banks: lanes from lo up (lane 0 among
    them with lane0)."""
    words = []
    for b in banks:
        s = _slot(h, b, list(avoid) + [w for w, _ in words])
        lanes = _lanes(h, lo)
        if lane0 and 0 not in lanes:
            lanes = [0] + lanes
        await h.damage(s, lanes)
        words.append((s, lanes))
    return words


def _burst_plan(h, words, tags):
    """One cycle: word i read by tag i, on the FMA pipe of its bank's phase
    if that pipe has no read yet (one instruction per pipe), else on its
    bank's shared port."""
    plan = {}
    pipes, sh_banks = set(), set()
    clients = h.rng.sample(range(h.geo.NSH), 2)
    for (s, _), tag in zip(words, tags):
        p = h.pipe(s & 1)
        if p not in pipes:
            pipes.add(p)
            h.fma_read(plan, s, tag)
        else:
            assert (s & 1) not in sh_banks, "test error: two shared reads on one bank"
            sh_banks.add(s & 1)
            h.sh_read(plan, clients[s & 1], s, tag)
    return plan


def _burst_banks(h):
    """Banks of the most first reads one cycle can hold: a pipe per bank
    phase (one pipe in the safety-monitor configuration) and a shared read
    per bank."""
    if h.geo.nfma == 1:
        b = h.rng.getrandbits(1)
        return [b, b, 1 - b]
    return [0, 0, 1, 1]


def _check(h, n0, expected):
    got = h.reports[n0:]
    assert got == expected, f"reports {got}, expected {expected}" + h._trace_text()


async def two_tags(h):
    words = await _damaged(h, [0, 1])
    tags = await h.take_tags(2)
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    if h.rng.getrandbits(1):
        await _step(h, _burst_plan(h, words, tags))
    else:
        plan = h.sh_read({}, h.rng.randrange(h.geo.NSH), words[0][0], tags[0])
        await _step(h, h.fma_read(plan, words[1][0], tags[1]))
    await h.settle()
    lane = min(words[0][1] + words[1][1])
    _check(h, n0, [(t + 2, lane, 0), (t + 3, lane, 0)])


async def full_burst(h):
    words = await _damaged(h, _burst_banks(h))
    tags = await h.take_tags(len(words))
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    await _step(h, _burst_plan(h, words, tags))
    await h.settle()
    lane = min(sum((l for _, l in words), []))
    _check(h, n0, [(t + 2 + i, lane, 0) for i in range(len(words))])


async def new_behind_pending(h):
    """A burst in t, another tag's first read in t + 1: its report comes in
    t + 3 (its C2), the burst's others after it with its info."""
    nl = h.geo.nlanes
    words = await _damaged(h, _burst_banks(h), lo=nl // 2)
    # The late word's lowest lane (0) is below the burst's (main configuration).
    late = await _damaged(h, [h.rng.getrandbits(1)], avoid=[w for w, _ in words], lane0=True)
    tags = await h.take_tags(len(words) + 1)
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    await _step(h, _burst_plan(h, words, tags[:-1]))
    plan = h.sh_read({}, h.rng.randrange(h.geo.NSH), late[0][0], tags[-1])
    await _step(h, plan)
    await h.settle()
    la = min(sum((l for _, l in words), []))
    lb = min(late[0][1])
    assert nl == 1 or la != lb
    exp = [(t + 2, la, 0), (t + 3, lb, 0)]
    exp += [(t + 4 + i, lb, 0) for i in range(len(words) - 1)]
    _check(h, n0, exp)


async def one_tag_two_ports_and_other(h):
    words = await _damaged(h, [0, 1])
    a, b = await h.take_tags(2)
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    # Tag a: FMA read of word 0 and shared read of word 1; tag b: FMA read
    # of word 1 (its own pipe, or the one pipe's other operand port).
    plan = h.sh_read({}, h.rng.randrange(h.geo.NSH), words[1][0], a)
    if h.geo.nfma == 1:
        # One pipe, one instruction: b reads on a shared port of bank 0.
        plan = h.fma_read(plan, words[0][0], a)
        await _step(h, plan)
        await _step(h, h.sh_read({}, 0, words[0][0], b))
        t_b = t + 1
    else:
        plan = h.fma_read(h.fma_read(plan, words[0][0], a), words[1][0], b)
        await _step(h, plan)
        t_b = t
    await h.settle()
    lane = min(words[0][1] + words[1][1])
    if t_b == t:
        _check(h, n0, [(t + 2, lane, 0), (t + 3, lane, 0)])
    else:
        _check(h, n0, [(t + 2, lane, 0), (t + 3, min(words[0][1]), 0)])


async def reported_beside_new(h):
    """Tag a has reported; in one cycle a reads again beside tag b's first
    damaged read: one report. Tag a's word has lanes no lower than b's."""
    nl = h.geo.nlanes
    wb_, = await _damaged(h, [0], lo=0)
    wa, = await _damaged(h, [1], lo=min(wb_[1]))
    a, b = await h.take_tags(2)
    await _step(h, h.fma_read({}, wa[0], a))
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    plan = h.sh_read({}, h.rng.randrange(h.geo.NSH), wa[0], a)
    await _step(h, h.fma_read(plan, wb_[0], b))
    await h.settle()
    assert nl == 1 or min(wa[1]) >= min(wb_[1])
    _check(h, n0, [(t + 2, min(wb_[1]), 0)])


async def _walk_grants(h, n):
    """Steps until n more walk reads were granted; returns their grant
    cycles and slots."""
    grants = []
    limit = (n + 1) * SCRUB_INTERVAL + 16
    while len(grants) < n:
        w0 = h.stats["walk_reads"]
        await _step(h, {})
        if h.stats["walk_reads"] > w0:
            grants.append((h.cycle - 2, h.walk_prev[0]))
        limit -= 1
        assert limit > 0, "scrubber walk reads not seen"
    return grants


async def scrubber(h):
    """Walk reads every SCRUB_INTERVAL cycles with the shared ports idle: a
    walk read of a damaged word in the cycle of an FMA read of another one
    (two reports, sub 0), then a walk read alone (sub 1)."""
    geo = h.geo
    d, = await _damaged(h, [h.rng.getrandbits(1)])
    tag, = await h.take_tags(1)
    await h.settle()
    await _step(h, {"scrub": (1, SCRUB_INTERVAL)})
    (g1, _), (g2, s2) = await _walk_grants(h, 2)
    assert g2 - g1 == SCRUB_INTERVAL, f"walk reads in cycles {g1} and {g2}"
    nxt = (s2 + 1) % geo.nslot
    assert nxt != d[0] and (nxt + 1) % geo.nslot != d[0], "test error: walk near the read word"
    lanes_w = [l for l in range(geo.nlanes) if h.rng.getrandbits(1)] or [0]
    await h.damage(nxt, lanes_w)
    g3 = g2 + SCRUB_INTERVAL
    while h.cycle < g3:
        await _step(h, {})
    n0 = h.n_reports()
    await _step(h, h.fma_read({}, d[0], tag))
    (g, s), = await _walk_grants(h, 1)
    assert (g, s) == (g3, nxt), f"walk read of slot {s} in cycle {g}, expected {nxt} in {g3}"
    lane = min(lanes_w + d[1])
    # The walk read alone: the next slot, damaged now, read in g3 + interval.
    alone = (nxt + 1) % geo.nslot
    lanes_a = [h.rng.randrange(geo.nlanes)]
    await h.damage(alone, lanes_a)
    (g4, s4), = await _walk_grants(h, 1)
    assert (g4, s4) == (g3 + SCRUB_INTERVAL, alone)
    await h.drain(3)
    _check(h, n0, [(g3 + 2, lane, 0), (g3 + 3, lane, 0), (g4 + 2, lanes_a[0], 1)])
    await _step(h, {"scrub": (0, SCRUB_INTERVAL)})
    await h.drain(24)  # a walk read already requested completes
    await h.settle()


async def restore_report(h):
    """A restore report (hb_ue) in the C1 cycle of a first damaged read: two
    reports with the lower of their lanes; hb_ue alone: one, its lane."""
    geo = h.geo
    d, = await _damaged(h, [h.rng.getrandbits(1)])
    tag, = await h.take_tags(1)
    await h.settle()
    n0, t = h.n_reports(), h.cycle
    hb_lane = h.rng.randrange(geo.nlanes)
    await _step(h, h.fma_read({}, d[0], tag))
    await _step(h, {"hb_ue": hb_lane})
    await h.drain(2)
    lane = min(d[1] + [hb_lane])
    t2 = h.cycle
    await _step(h, {"hb_ue": hb_lane})
    await h.settle()
    _check(h, n0, [(t + 2, lane, 0), (t + 3, lane, 0), (t2 + 1, hb_lane, 0)])


CASES = [two_tags, full_burst, new_behind_pending, one_tag_two_ports_and_other,
         reported_beside_new, restore_report]


@cocotb.test()
async def test_vrf_ue_count(dut):
    h = ReportHarness(dut)
    await h.start()
    await h.reset()
    await h.allocate_all()
    for trial in range(8):
        for case in CASES:
            await case(h)
    for trial in range(2):
        await scrubber(h)
    await h.settle()
    s = h.stats
    dut._log.info("ue_count: %s", dict(s))
    assert s["ecc_ue_reports"] == len(h.reports) == h.rm.formed
    assert h.rm.max_pending >= len(_burst_banks(h)) - 1
