"""Orphaned reads report nothing: a shared-port request held past its
instruction's flush carries orphan = 1 until its grant; the uncorrectable
lane words its grant returns make no ECC_UE report, set no reported bit of
its tag and no reported-since-written mark.

Each case damages a word (double-bit errors in random lanes), requests it
on a shared client against one or two other clients of the same bank
(clean words), raises the orphan bit in the next cycle if the request was
held, and lets it be granted; a request granted at once is an ordinary
read (it reports), and the case is tried again with a fresh word and tag.
Checked by the harness against its model every cycle and here against the
case's intent:
  no report; a later save of the word returns old_rep 0; the orphaned
  read's tag then reports its first non-orphaned damaged read; a save of
  the word in the orphaned read's grant cycle, or in the cycle after it,
  returns old_rep 0; an orphaned read beside another tag's first damaged
  read (FMA port, other bank) in one cycle: one report, with that read's
  lane even when the orphaned word's lane is lower; an orphaned read and
  another tag's FMA read of the same word in one cycle: one report, and the
  FMA read marks the word."""

from types import SimpleNamespace

import cocotb

from vrf_report_harness import ReportHarness

SAVE_IDX = 3  # completion-queue index whose writes save
SAVE_TAG = SAVE_IDX
TRIES = 8


def _slot(h, bank, avoid=()):
    s = 2 * h.rng.randrange(h.geo.nslot // 2) + bank
    while s in avoid:
        s = 2 * h.rng.randrange(h.geo.nslot // 2) + bank
    return s


def _clean_slot(h, bank, avoid=()):
    """A slot of the bank whose lane words hold no error."""
    while True:
        s = _slot(h, bank, avoid)
        if not any(h.model.read(s)[1]):
            return s


def _mask(lanes):
    return sum(1 << l for l in lanes)


def _lanes(h):
    nl = h.geo.nlanes
    return sorted(h.rng.sample(range(nl), h.rng.randint(1, nl)))


async def _save(h, slot):
    """A saving write of slot now; returns the checked old_rep."""
    n = len(h.pushes)
    await h.step(h.write_plan({}, slot, h.random_lane_we(), SAVE_TAG))
    await h.step({})
    assert len(h.pushes) == n + 1 and h.pushes[-1][2] == slot, "saving write pushed nothing"
    return h.pushes[-1][3]


async def _orphaned(h, ncomp=None, lanes=None, bank=None, at_grant=None):
    """Damages a word and reads it on an orphaned shared request: requested
    against ncomp clients of its bank (clean words), its orphan bit raised
    in the next cycle, held until granted. at_grant(plan, slot) adds to the
    plan of the grant cycle (ncomp 1: the grant is the cycle after the
    request). A request granted at once is an ordinary read (it reports):
    tried again with a fresh word and tag. Returns slot, lanes, tag, grant
    cycle and the report count before the request."""
    geo = h.geo
    ncomp = ncomp or h.rng.randint(1, 2)
    assert at_grant is None or ncomp == 1
    for _ in range(TRIES):
        b = h.rng.getrandbits(1) if bank is None else bank
        d = _slot(h, b)
        ln = lanes or _lanes(h)
        await h.damage(d, ln)
        tag, comp = await h.take_tag(), await h.take_tag()
        await h.settle()
        n0 = h.n_reports()
        clients = h.rng.sample(range(geo.NSH), ncomp + 1)
        cd = clients[0]
        plan = h.sh_read({}, cd, d, tag)
        for c in clients[1:]:
            h.sh_read(plan, c, _clean_slot(h, b, [d]), comp)
        await h.step(plan)
        if h.sh_held[cd] is None:
            h.stats["orphan_retries"] += 1
            await h.settle()
            continue
        plan = {"sh_orphan": [cd]}
        if at_grant is not None:
            at_grant(plan, d)
        while True:
            grant = h.cycle
            await h.step(plan)
            if h.sh_held[cd] is None:
                break
            assert at_grant is None, "held request not granted alone"
            plan = {}
        h.stats["orphan_cases"] += 1
        return SimpleNamespace(slot=d, lanes=ln, tag=tag, grant=grant, n0=n0)
    raise AssertionError(f"the damaged request was granted at once {TRIES} times")


async def plain(h):
    o = await _orphaned(h)
    await h.settle()
    assert h.n_reports() == o.n0, "orphaned read reported"
    assert await _save(h, o.slot) == 0, "orphaned read marked the word"
    # The tag's bit is clear: its first non-orphaned damaged read reports.
    d2 = _slot(h, h.rng.getrandbits(1), [o.slot])
    await h.damage(d2, [0])
    await h.settle()
    n1, t = h.n_reports(), h.cycle
    await h.step(h.fma_read({}, d2, o.tag))
    await h.settle()
    assert h.reports[n1:] == [(t + 2, 0, 0)], f"reports {h.reports[n1:]}"


async def save_in_grant_cycle(h):
    o = await _orphaned(h, ncomp=1, at_grant=lambda plan, d: h.write_plan(
        plan, d, h.random_lane_we(), SAVE_TAG))
    n = len(h.pushes)
    await h.step({})
    assert len(h.pushes) == n + 1 and h.pushes[-1][2] == o.slot, "saving write pushed nothing"
    assert h.pushes[-1][3] == 0, "the orphaned read of the save cycle marked the save"
    await h.settle()
    assert h.n_reports() == o.n0, "orphaned read reported"


async def save_after_grant(h):
    o = await _orphaned(h, ncomp=1)
    assert await _save(h, o.slot) == 0, "the orphaned read of the cycle before marked the save"
    await h.settle()
    assert h.n_reports() == o.n0, "orphaned read reported"


async def beside_report(h):
    """In the orphaned read's grant cycle another tag's first damaged read
    (FMA port, other bank): one report, the lane of that read, though the
    orphaned word's lane is lower (main configuration)."""
    geo = h.geo
    bank = h.rng.getrandbits(1)
    lo = min(1, geo.nlanes - 1)
    d3 = _slot(h, 1 - bank)
    l3 = sorted(h.rng.sample(range(lo, geo.nlanes), h.rng.randint(1, geo.nlanes - lo)))
    await h.damage(d3, l3)
    tag3 = await h.take_tag()
    o = await _orphaned(h, ncomp=1, lanes=[0], bank=bank,
                        at_grant=lambda plan, d: h.fma_read(plan, d3, tag3))
    await h.settle()
    assert h.reports[o.n0:] == [(o.grant + 2, l3[0], 0)], f"reports {h.reports[o.n0:]}"
    assert await _save(h, o.slot) == 0, "orphaned read marked the word"
    assert await _save(h, d3) == _mask(l3), "the FMA read did not mark its word"


async def same_word_fma(h):
    """An orphaned read and another tag's FMA read of the same word in one
    cycle: one report; the FMA read marks the word."""
    tag_f = await h.take_tag()
    o = await _orphaned(h, ncomp=1,
                        at_grant=lambda plan, d: h.fma_read(plan, d, tag_f))
    await h.settle()
    assert h.reports[o.n0:] == [(o.grant + 2, o.lanes[0], 0)], f"reports {h.reports[o.n0:]}"
    assert await _save(h, o.slot) == _mask(o.lanes), "the FMA read did not mark its word"


CASES = [plain, save_in_grant_cycle, save_after_grant, beside_report, same_word_fma]


@cocotb.test()
async def test_vrf_ue_orphan(dut):
    h = ReportHarness(dut)
    await h.start()
    await h.reset()
    h.hb_save = 1 << SAVE_IDX
    await h.allocate_all()
    for trial in range(10):
        for case in CASES:
            await case(h)
    await h.settle()
    s = h.stats
    dut._log.info("ue_orphan: %s", dict(s))
    assert s["orphan_cases"] == 10 * len(CASES)
    assert s["orphan_ue_reads"] >= s["orphan_cases"]
    assert s["ecc_ue_reports"] == len(h.reports) == h.rm.formed
