"""Save marks (old_rep of the bank write interface): a lane word that a read
reported uncorrectable after its last write is marked in the push of its save;
a write of the lane word (instruction, scrubber) clears the mark, a restore
write puts back the marks of the save (rst_mark on the lanes rst_mark_we,
the other lanes keep theirs).

Directed cases on random slots of both banks and random lane sets, each saved
through a saving write and checked twice: by the harness against its cycle
model (every push: slot, tag, raw old word, old_rep and push_rep) and here
against the lanes the case intends:
  read, then saved (marked); read, written, then saved (written lanes clear);
  read one cycle before the saving write (its report forms in the save
  cycle) and in the same cycle (the read returns the saved word): marked,
  and the lanes not written keep the mark; read with a write of the word in
  its report cycle or in its address cycle (the written lanes, damaged again
  by the write, are not marked); a damaged word never read (not marked); a
  restore write of the word with errors in some of its lanes and random
  marks to put back (the lanes rst_mark_we take rst_mark, the others keep
  the read's marks, whatever the restored word's errors) and a read after
  it; the scrubber's walk read marks.
  Then random traffic with saves and single- and double-bit injections,
  every push checked against the model."""

import random

import cocotb

from vrf_harness import VrfHarness

SAVE_IDX = 3  # completion-queue index whose writes save
SAVE_TAG = SAVE_IDX  # tag (wrap 0) of a saving write
PLAIN_TAG = 0  # tag of a write that does not save


def _flip2(h):
    bits = h.rng.sample(range(h.geo.WORD_W), 2)
    return sum(1 << b for b in bits)


def _pipe(h, bank):
    """The FMA pipe whose bank phase is `bank` this cycle."""
    if h.geo.nfma == 1:
        return 0
    return next(p for p in range(h.geo.nfma) if h.fma_bank(p) == bank)


def _add_write(h, plan, slot, lane_we, tag):
    w = (slot, 0, tag, h.random_words(), lane_we)
    plan.setdefault("fma_wr", {})[_pipe(h, slot & 1)] = w
    return plan


def _add_read(h, plan, slot):
    """A read of slot in this cycle: an FMA port of the bank's pipe or a
    shared port (granted in the cycle: no other shared request)."""
    if h.rng.random() < 0.5:
        k = h.rng.randrange(h.geo.NREAD_FMA)
        plan.setdefault("fma_rd", {})[_pipe(h, slot & 1) * h.geo.NREAD_FMA + k] = slot
    else:
        plan.setdefault("sh_rd", {})[h.rng.randrange(h.geo.NSH)] = slot
    return plan


async def _step(h, plan):
    await h.step(plan)
    assert all(s is None for s in h.sh_held), "shared read not granted in its cycle"


async def _damage(h, slot, lanes):
    """Slot written clean, then double-bit errors in the given lanes, one lane
    written at a time with only its enable (the bench's injection: arm, then
    write)."""
    await _step(h, _add_write(h, {}, slot, (1 << h.geo.nlanes) - 1, PLAIN_TAG))
    for lane in lanes:
        await _step(h, {"inj": (lane, _flip2(h))})
        await _step(h, _add_write(h, {}, slot, 1 << lane, PLAIN_TAG))
        assert h.inj_armed is None
    _, status = h.model.read(slot)
    assert all(status[l] == "ue" for l in lanes)


async def _save(h, slot, plan=None, lane_we=None):
    """A saving write of slot now (with plan); returns the checked old_rep."""
    if lane_we is None:
        lane_we = h.random_lane_we()
    n = len(h.pushes)
    await _step(h, _add_write(h, plan or {}, slot, lane_we, SAVE_TAG))
    await _step(h, {})
    assert len(h.pushes) == n + 1, "saving write pushed nothing"
    assert h.pushes[-1][2] == slot
    return h.pushes[-1][3], lane_we


def _lanes(h):
    nl = h.geo.nlanes
    return sorted(h.rng.sample(range(nl), h.rng.randint(1, nl)))


def _mask(lanes):
    return sum(1 << l for l in lanes)


def _slot(h, bank):
    return 2 * h.rng.randrange(h.geo.nslot // 2) + bank


async def case_read_save(h, slot, lanes):
    await _damage(h, slot, lanes)
    await _step(h, _add_read(h, {}, slot))
    await h.drain(h.rng.randint(1, 4))
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes)


async def case_read_write_save(h, slot, lanes):
    await _damage(h, slot, lanes)
    await _step(h, _add_read(h, {}, slot))
    await h.drain(2)
    we = h.random_lane_we()
    await _step(h, _add_write(h, {}, slot, we, PLAIN_TAG))
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes) & ~we


async def case_report_in_save_cycle(h, slot, lanes):
    """Read in t-1, saving write in t (the report forms in the save cycle)."""
    await _damage(h, slot, lanes)
    await _step(h, _add_read(h, {}, slot))
    rep, we = await _save(h, slot)
    assert rep == _mask(lanes)
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes) & ~we


async def case_read_in_save_cycle(h, slot, lanes):
    """Read in the saving write's cycle: it returns the saved word."""
    await _damage(h, slot, lanes)
    rep, we = await _save(h, slot, _add_read(h, {}, slot))
    assert rep == _mask(lanes)
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes) & ~we


async def case_write_in_report_cycle(h, slot, lanes):
    """Read in t, a write of the word in t+1 that damages a written lane
    again: written lanes unmarked, the others marked."""
    await _damage(h, slot, lanes)
    we = h.random_lane_we()
    relane = h.rng.choice([l for l in range(h.geo.nlanes) if (we >> l) & 1])
    await _step(h, _add_read(h, {"inj": (relane, _flip2(h))}, slot))
    await _step(h, _add_write(h, {}, slot, we, PLAIN_TAG))
    assert h.inj_armed is None and h.model.read(slot)[1][relane] == "ue"
    await h.drain(2)
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes) & ~we


async def case_write_in_address_cycle(h, slot, lanes):
    """Read and a write of the word (damaging a written lane again) in the
    same cycle: the read reports the old word; written lanes unmarked."""
    await _damage(h, slot, lanes)
    we = h.random_lane_we()
    relane = h.rng.choice([l for l in range(h.geo.nlanes) if (we >> l) & 1])
    await _step(h, {"inj": (relane, _flip2(h))})
    await _step(h, _add_read(h, _add_write(h, {}, slot, we, PLAIN_TAG), slot))
    assert h.inj_armed is None and h.model.read(slot)[1][relane] == "ue"
    await h.drain(2)
    rep, _ = await _save(h, slot)
    assert rep == _mask(lanes) & ~we


async def case_never_read(h, slot, lanes):
    await _damage(h, slot, lanes)
    await h.drain(2)
    rep, _ = await _save(h, slot)
    assert rep == 0


async def case_restore_puts_back(h, slot, lanes):
    """A read marks the damaged word; a restore of it with the errors of only
    some of those lanes (every other one, the first or the second in turn)
    and random marks to put back: the lanes rst_mark_we hold rst_mark, the
    others the read's marks; a read after it marks the damaged lanes the
    saving write left."""
    nl = h.geo.nlanes
    await _damage(h, slot, lanes)
    await _step(h, _add_read(h, {}, slot))
    await h.drain(2)
    keep = lanes[h.stats["restores"] % 2::2]
    words = list(h.model.mem[slot])
    flips = [h.model.err.get((slot, l), 0) if l in keep else 0 for l in range(nl)]
    m_we, m = h.mark_rng.getrandbits(nl), h.mark_rng.getrandbits(nl)
    await _step(h, {"rst": {slot & 1: (slot, words, flips, m_we, m)}})
    put = (m & m_we) | (_mask(lanes) & ~m_we)
    rep, we = await _save(h, slot)
    assert rep == put
    await _step(h, _add_read(h, {}, slot))
    await h.drain(1)
    rep, _ = await _save(h, slot)
    assert rep == (put | _mask(keep)) & ~we


CASES = [case_read_save, case_read_write_save, case_report_in_save_cycle,
         case_read_in_save_cycle, case_write_in_report_cycle,
         case_write_in_address_cycle, case_never_read, case_restore_puts_back]


async def scrub_walk(h):
    """Walk reads mark: damaged words in both banks, saved after a whole walk
    pass has read them (marked); a word damaged after the walk (not marked)."""
    geo = h.geo
    slots = [_slot(h, b) for b in (0, 1)]
    while slots[0] // 2 == slots[1] // 2:
        slots[1] = _slot(h, 1)
    lanes = {s: _lanes(h) for s in slots}
    for s in slots:
        await _damage(h, s, lanes[s])
    h.scrub_track = True
    await _step(h, {"scrub": (1, 16)})
    walks = h.stats["walk_reads"]
    limit = geo.nslot * 16 + 64
    while h.stats["walk_reads"] < walks + geo.nslot + 1:  # every slot, then slot 0
        await _step(h, {})
        limit -= 1
        assert limit > 0, "scrubber walk did not pass every slot"
    await _step(h, {"scrub": (0, 16)})
    await h.drain(24)  # a walk read already requested completes
    for s in slots:
        rep, _ = await _save(h, s)
        assert rep == _mask(lanes[s]), f"walk read of slot {s}: mark {rep:#x}"
    fresh = [s for s in range(geo.nslot) if s not in slots][0]
    await _damage(h, fresh, lanes[slots[0]])
    rep, _ = await _save(h, fresh)
    assert rep == 0
    h.scrub_track = False


@cocotb.test()
async def test_vrf_ue_mark(dut):
    h = VrfHarness(dut)
    # the marks the restores put back come from a stream of their own, so that
    # the traffic of the harness's seed is independent of them
    h.mark_rng = random.Random(cocotb.RANDOM_SEED * 7919 + 16)
    geo = h.geo
    await h.start()
    await h.reset()
    h.hb_save = 1 << SAVE_IDX
    for trial in range(24):
        bank = trial % geo.NBANK
        for case in CASES:
            await case(h, _slot(h, bank), _lanes(h))
    ue_before = h.stats["ecc_ue_reports"]
    await scrub_walk(h)
    assert h.stats["ecc_ue_reports"] > ue_before
    # Random traffic: half the queue indices save.
    directed = h.stats["saves_marked"]
    assert directed >= 24 * 3 and h.stats["walk_reads"] > geo.nslot
    h.hb_save = h.rng.getrandbits(geo.MAX_CQ) | (1 << SAVE_IDX)
    await h.run(2000, p_inj=0.1)
    await h.drain()
    s = h.stats
    dut._log.info("ue_mark: %s", dict(s))
    assert s["saves"] == len(h.pushes)
    assert s["saves_marked"] - directed >= 20, "random traffic made too few marked saves"
