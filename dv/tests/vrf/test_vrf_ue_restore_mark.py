"""Restore writes put back the reported-since-written marks of the save: a
history restore write (bank_wr.rst) sets the mark of each lane in its
rst_mark_we (the lanes the saving write wrote) to that lane's rst_mark (its
mark at the save), whatever the restored word's errors; a lane outside
rst_mark_we keeps its mark, as if it were not written; bank_wr.old_rep the
cycle after it returns the marks before it, as after a save.

Directed cases on random slots of both banks, restored words with
double-bit errors in random lanes, random rst_mark_we and rst_mark (random
rst_mark bits outside rst_mark_we too, which must not count), each checked
by the harness against its model (old_rep after every restore write and
save, ecc_ue every cycle) and here against the lanes the case intends:
  a restore of an uncorrectable word over an unmarked one (old_rep 0),
  then a save with no read between (old_rep rst_mark on rst_mark_we), in
  the cycle after the restore or later; a restore over a word that a read
  marked (old_rep its marks; afterwards rst_mark on rst_mark_we, the read's
  marks elsewhere); a read whose set falls in the restore cycle (old_rep
  has it; it stays on the lanes outside rst_mark_we, rst_mark wins on the
  others); a read in the restore cycle itself (returns the old word:
  old_rep has it; it marks the lanes outside rst_mark_we only); two
  restores of the word with no read between (the second's old_rep: the
  first's marks); an uncorrectable word restored twice with rst_mark 0 on
  every lane (the restore marks nothing: old_rep 0 both times) and with
  rst_mark set on its damaged lanes (the second's old_rep has them); after
  a restore, an instruction write of some lanes clears their marks; a read
  of the restored word by a tag that has not reported reports and marks
  its damaged lanes."""

import cocotb

from vrf_report_harness import ReportHarness

SAVE_IDX = 3  # completion-queue index whose writes save
SAVE_TAG = SAVE_IDX


def _slot(h, bank=None):
    if bank is None:
        bank = h.rng.getrandbits(1)
    return 2 * h.rng.randrange(h.geo.nslot // 2) + bank


def _lanes(h, empty=False):
    nl = h.geo.nlanes
    lanes = [l for l in range(nl) if h.rng.getrandbits(1)]
    return lanes if lanes or empty else [h.rng.randrange(nl)]


def _mask(lanes):
    return sum(1 << l for l in lanes)


async def _restore(h, slot, ue_lanes, m_we, m, plan=None):
    """A restore write of slot now (with plan) that puts back the marks m on
    the lanes m_we; returns the checked old_rep of the next cycle."""
    n = len(h.rst_reps)
    await h.step(h.restore_plan(plan or {}, slot, ue_lanes, m_we, m))
    await h.step({})
    assert len(h.rst_reps) == n + 1 and h.rst_reps[-1][2] == slot, "restore write not checked"
    return h.rst_reps[-1][3]


async def _save(h, slot, lane_we=None):
    """A saving write of slot now; returns the checked old_rep."""
    if lane_we is None:
        lane_we = h.random_lane_we()
    n = len(h.pushes)
    await h.step(h.write_plan({}, slot, lane_we, SAVE_TAG))
    await h.step({})
    assert len(h.pushes) == n + 1 and h.pushes[-1][2] == slot, "saving write pushed nothing"
    return h.pushes[-1][3]


async def _clean(h, slot):
    full = (1 << h.geo.nlanes) - 1
    await h.step(h.write_plan({}, slot, full))
    await h.drain(1)


async def _read_report(h, slot, tag):
    await h.step(h.fma_read({}, slot, tag))
    await h.settle()


def _put(old, m_we, m):
    """The marks after a restore write that puts back m on the lanes m_we."""
    return (old & ~m_we) | (m & m_we)


def _marks(h):
    """Random rst_mark_we and rst_mark lane masks."""
    nl = h.geo.nlanes
    return h.rng.getrandbits(nl), h.rng.getrandbits(nl)


async def put_back_then_save(h):
    """Uncorrectable word restored over a clean unmarked one; saved with no
    read between, 1 to 3 cycles after the restore."""
    d, u = _slot(h), _lanes(h)
    m_we, m = _marks(h)
    await _clean(h, d)
    assert await _restore(h, d, u, m_we, m) == 0
    await h.drain(h.rng.randint(0, 2))
    assert await _save(h, d) == m & m_we, "marks not put back from rst_mark on rst_mark_we"


async def save_right_after(h):
    """The save in the cycle right after the restore write."""
    d, u = _slot(h), _lanes(h)
    m_we, m = _marks(h)
    await _clean(h, d)
    n = len(h.pushes)
    await h.step(h.restore_plan({}, d, u, m_we, m))
    await h.step(h.write_plan({}, d, h.random_lane_we(), SAVE_TAG))
    assert h.rst_reps[-1][2] == d and h.rst_reps[-1][3] == 0
    await h.step({})
    assert len(h.pushes) == n + 1 and h.pushes[-1][3] == m & m_we


async def over_marked(h):
    """A restore over a word a read marked: old_rep the marks; afterwards
    rst_mark on rst_mark_we, the read's marks on the other lanes (clean or
    uncorrectable restored lane words alike)."""
    d, r = _slot(h), _lanes(h)
    await h.damage(d, r)
    await _read_report(h, d, await h.take_tag())
    u = _lanes(h, empty=True)
    m_we, m = _marks(h)
    assert await _restore(h, d, u, m_we, m) == _mask(r), (
        "old_rep after the restore lacks the marks")
    assert await _save(h, d) == _put(_mask(r), m_we, m)


async def set_in_restore_cycle(h):
    """A read in t - 1 forms its set in t, the restore write's cycle: old_rep
    has it; rst_mark wins on rst_mark_we, the set stays on the other lanes."""
    d, r = _slot(h), _lanes(h)
    await h.damage(d, r)
    await h.settle()
    tag = await h.take_tag()
    await h.step(h.fma_read({}, d, tag))
    u = _lanes(h, empty=True)
    m_we, m = _marks(h)
    assert await _restore(h, d, u, m_we, m) == _mask(r), "old_rep lacks the set of its cycle"
    await h.settle()
    assert await _save(h, d) == _put(_mask(r), m_we, m), (
        "the set of the restore cycle: not overridden on rst_mark_we or lost elsewhere")


async def read_in_restore_cycle(h):
    """A read in the restore write's cycle returns the old word: old_rep has
    its lanes; its set (the next cycle) marks the lanes outside rst_mark_we
    only (those the restore wrote as it puts back their marks)."""
    d, r = _slot(h), _lanes(h)
    await h.damage(d, r)
    await h.settle()
    tag = await h.take_tag()
    u = _lanes(h, empty=True)
    m_we, m = _marks(h)
    n0, t = h.n_reports(), h.cycle
    assert await _restore(h, d, u, m_we, m, h.fma_read({}, d, tag)) == _mask(r)
    await h.settle()
    assert h.reports[n0:] == [(t + 2, r[0], 0)], f"reports {h.reports[n0:]}"
    assert await _save(h, d) == _put(_mask(r), m_we, m)


async def restore_twice(h):
    """A word restored twice with no read between: the second restore sees
    the first's marks."""
    d, u = _slot(h), _lanes(h)
    m_we, m = _marks(h)
    await _clean(h, d)
    assert await _restore(h, d, u, m_we, m) == 0
    await h.drain(h.rng.randint(0, 3))
    u2 = u if h.rng.getrandbits(1) else _lanes(h, empty=True)
    m2_we, m2 = _marks(h)
    first = m & m_we
    assert await _restore(h, d, u2, m2_we, m2) == first, (
        "second restore: marks of the first missing")
    assert await _save(h, d) == _put(first, m2_we, m2)


async def unreported_twice(h):
    """An uncorrectable word restored twice with rst_mark 0 on every lane (no
    read reported it before its save): the restores mark nothing, old_rep 0
    both times; then with rst_mark set on its damaged lanes (a read reported
    it): the second restore's old_rep has them."""
    full = (1 << h.geo.nlanes) - 1
    d, u = _slot(h), _lanes(h)
    await _clean(h, d)
    for _ in range(2):
        assert await _restore(h, d, u, full, 0) == 0, "a restore marked the word it restored"
        await h.drain(h.rng.randint(0, 2))
    assert await _save(h, d, full) == 0
    await _clean(h, d)
    assert await _restore(h, d, u, full, _mask(u)) == 0
    await h.drain(h.rng.randint(0, 2))
    assert await _restore(h, d, u, full, _mask(u)) == _mask(u)
    assert await _save(h, d, full) == _mask(u)


async def write_after_restore(h):
    """An instruction write after the restore clears the lanes it writes."""
    d, u = _slot(h), _lanes(h)
    m_we, m = _marks(h)
    await _clean(h, d)
    await _restore(h, d, u, m_we, m)
    we = h.random_lane_we()
    await h.step(h.write_plan({}, d, we))
    assert await _save(h, d) == m & m_we & ~we


async def read_after_restore(h):
    """A tag that has not reported reads the restored uncorrectable word:
    a report (its own machine check); the read marks its damaged lanes."""
    d, u = _slot(h), _lanes(h)
    m_we, m = _marks(h)
    await _clean(h, d)
    await _restore(h, d, u, m_we, m)
    tag = await h.take_tag()
    n0, t = h.n_reports(), h.cycle
    await _read_report(h, d, tag)
    assert h.reports[n0:] == [(t + 2, u[0], 0)], f"reports {h.reports[n0:]}"
    assert await _save(h, d) == (m & m_we) | _mask(u)


CASES = [put_back_then_save, save_right_after, over_marked, set_in_restore_cycle,
         read_in_restore_cycle, restore_twice, unreported_twice, write_after_restore,
         read_after_restore]


@cocotb.test()
async def test_vrf_ue_restore_mark(dut):
    h = ReportHarness(dut)
    await h.start()
    await h.reset()
    h.hb_save = 1 << SAVE_IDX
    await h.allocate_all()
    for trial in range(12):
        for case in CASES:
            await case(h)
    await h.settle()
    s = h.stats
    dut._log.info("ue_restore_mark: %s", dict(s))
    assert len(h.rst_reps) >= 12 * 12
    assert sum(1 for r in h.rst_reps if r[3]) >= 12 * 4, "too few restores over marked words"
    assert s["ecc_ue_reports"] == len(h.reports) == h.rm.formed
