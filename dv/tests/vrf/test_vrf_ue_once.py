"""One ECC_UE report per reading instruction: the reads of one tag that
return uncorrectable lane words report once, in C2 of the first such read,
until the tag's index is allocated again.

Directed cases on double-bit errors in random lanes of random slots of both
banks, each with a fresh allocation of a tag index, each checked twice: by
the harness against its report model every cycle (valid, lane, sub) and here
against the count and cycle the case intends:
  the same word twice on one shared port in consecutive cycles, on one FMA
  port two cycles apart, on two FMA ports in one cycle (VS1 = VS2), on an
  FMA and a shared port in one cycle and in consecutive cycles (one report);
  two damaged words in consecutive cycles and in one cycle (one report, the
  lowest lane of the first cycle); a read of the same word much later, after
  the word was written and damaged again, after an allocation of another
  index, after an allocation handshake without ready or without valid (no
  report); an allocation of the index (a report again, then none); an
  allocation in the cycle the first read's bit is set (the allocation wins:
  the next read reports); a clean read first (the first damaged read
  reports); another tag reading the same word (its own report)."""

from types import SimpleNamespace

import cocotb

from vrf_report_harness import ReportHarness


def _lanes(h):
    nl = h.geo.nlanes
    return sorted(h.rng.sample(range(nl), h.rng.randint(1, nl)))


def _slot(h, bank):
    return 2 * h.rng.randrange(h.geo.nslot // 2) + bank


def _clean(h, bank):
    """A slot of the bank whose lane words hold no error."""
    while True:
        s = _slot(h, bank)
        if not any(h.model.read(s)[1]):
            return s


async def _step(h, plan):
    await h.step(plan)
    assert all(s is None for s in h.sh_held), "shared read not granted in its cycle"


async def _expect(h, n0, count, first=None):
    """count reports since n0 once everything has settled; the first of them
    in cycle `first`."""
    await h.settle()
    got = h.reports[n0:]
    assert len(got) == count, f"{len(got)} ecc_ue reports, expected {count}: {got}"
    if first is not None and count:
        assert got[0][0] == first, f"first report in cycle {got[0][0]}, expected {first}"
    return got


async def _start(h, idx, nwords=1, banks=None):
    """A case's start: index idx freshly allocated, nwords damaged words
    (random lanes, in the given banks or random ones); returns its tag, the
    words and lanes, and the report count before the case's reads."""
    tag = await h.allocate(idx)
    banks = banks or [h.rng.getrandbits(1) for _ in range(nwords)]
    words = []
    for b in banks:
        s = _slot(h, b)
        while s in [w for w, _ in words]:
            s = _slot(h, b)
        lanes = _lanes(h)
        await h.damage(s, lanes)
        words.append((s, lanes))
    await h.settle()
    return SimpleNamespace(tag=tag, words=words, n0=h.n_reports())


async def same_shared_port(h, idx):
    c = await _start(h, idx)
    (d, lanes), = c.words
    cl = h.rng.randrange(h.geo.NSH)
    t = h.cycle
    await _step(h, h.sh_read({}, cl, d, c.tag))
    await _step(h, h.sh_read({}, cl, d, c.tag))
    got = await _expect(h, c.n0, 1, t + 2)
    assert got[0][1] == lanes[0]


async def same_fma_port(h, idx):
    c = await _start(h, idx)
    (d, lanes), = c.words
    k = h.rng.randrange(h.geo.NREAD_FMA)
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag, k))
    await _step(h, {})
    await _step(h, h.fma_read({}, d, c.tag, k))
    got = await _expect(h, c.n0, 1, t + 2)
    assert got[0][1] == lanes[0]


async def two_fma_ports(h, idx):
    c = await _start(h, idx)
    (d, _), = c.words
    k0, k1 = h.rng.sample(range(h.geo.NREAD_FMA), 2)
    t = h.cycle
    await _step(h, h.fma_read(h.fma_read({}, d, c.tag, k0), d, c.tag, k1))
    await _expect(h, c.n0, 1, t + 2)


async def fma_and_shared_same_cycle(h, idx):
    c = await _start(h, idx)
    (d, _), = c.words
    t = h.cycle
    await _step(h, h.sh_read(h.fma_read({}, d, c.tag), h.rng.randrange(h.geo.NSH), d, c.tag))
    await _expect(h, c.n0, 1, t + 2)


async def fma_then_shared(h, idx):
    c = await _start(h, idx)
    (d, _), = c.words
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), d, c.tag))
    await _step(h, h.fma_read({}, d, c.tag))
    await _expect(h, c.n0, 1, t + 2)


async def two_words_two_cycles(h, idx):
    c = await _start(h, idx, nwords=2)
    (d0, l0), (d1, _) = c.words
    t = h.cycle
    await _step(h, h.fma_read({}, d0, c.tag))
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), d1, c.tag))
    got = await _expect(h, c.n0, 1, t + 2)
    assert got[0][1] == l0[0], "report lane not that of the first read"


async def two_words_one_cycle(h, idx):
    c = await _start(h, idx, nwords=2, banks=[0, 1])
    (d0, l0), (d1, l1) = c.words
    t = h.cycle
    cl = h.rng.randrange(h.geo.NSH)
    await _step(h, h.sh_read(h.fma_read({}, d0, c.tag), cl, d1, c.tag))
    got = await _expect(h, c.n0, 1, t + 2)
    assert got[0][1] == min(l0 + l1)


async def later_and_rewritten(h, idx):
    """Much later, and after the word is written and damaged again: the
    instruction has reported; no report."""
    c = await _start(h, idx)
    (d, lanes), = c.words
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    await h.drain(20)
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), d, c.tag))
    await h.damage(d, lanes)
    await _step(h, h.fma_read({}, d, c.tag))
    await _expect(h, c.n0, 1, t + 2)


async def other_allocations(h, idx):
    """Another index allocated; the same index offered without ready and
    ready without valid: no allocation of this index, no report again."""
    geo = h.geo
    c = await _start(h, idx)
    (d, _), = c.words
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    await h.drain(2)
    other = (idx + 1 + h.rng.randrange(geo.cq_depth - 1)) % geo.cq_depth
    await h.allocate(other)
    await _step(h, {"alloc_hs": (1, 0, c.tag ^ (1 << 4))})
    await _step(h, {"alloc_hs": (0, 1, c.tag ^ (1 << 4))})
    await h.drain(1)
    await _step(h, h.fma_read({}, d, c.tag))
    await _step(h, h.sh_read({}, h.rng.randrange(geo.NSH), d, c.tag))
    await _expect(h, c.n0, 1, t + 2)


async def reallocated(h, idx):
    """A new allocation of the index: its next damaged read reports again,
    once."""
    c = await _start(h, idx)
    (d, _), = c.words
    t0 = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    await h.drain(3)
    tag = await h.allocate(idx)
    await h.drain(h.rng.randint(0, 3))
    t1 = h.cycle
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), d, tag))
    await _step(h, h.fma_read({}, d, tag))
    got = await _expect(h, c.n0, 2, t0 + 2)
    assert got[1][0] == t1 + 2, "report after the new allocation not in C2"


async def alloc_with_set(h, idx):
    """The read in t returns its word in t + 1, where the allocation of the
    same index falls: the allocation wins, the next read reports."""
    c = await _start(h, idx)
    (d, _), = c.words
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    tag = await h.allocate(idx)
    await h.drain(1)
    await _step(h, h.fma_read({}, d, tag))
    got = await _expect(h, c.n0, 2, t + 2)
    assert got[1][0] == t + 5


async def clean_first(h, idx):
    """A clean read of the tag sets nothing: its first damaged read reports."""
    c = await _start(h, idx)
    (d, _), = c.words
    clean = _clean(h, h.rng.getrandbits(1))
    await _step(h, h.fma_read({}, clean, c.tag))
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), clean, c.tag))
    await h.drain(2)
    t = h.cycle
    await _step(h, h.sh_read({}, h.rng.randrange(h.geo.NSH), d, c.tag))
    await _expect(h, c.n0, 1, t + 2)


async def other_tag(h, idx):
    """Another instruction reading the same damaged word later is its own
    machine check: reported once more."""
    geo = h.geo
    c = await _start(h, idx)
    (d, _), = c.words
    other = (idx + 1) % geo.cq_depth
    tag_b = await h.allocate(other)
    t = h.cycle
    await _step(h, h.fma_read({}, d, c.tag))
    await h.drain(3)
    await _step(h, h.sh_read({}, h.rng.randrange(geo.NSH), d, tag_b))
    await _step(h, h.fma_read({}, d, c.tag))
    await _step(h, h.fma_read({}, d, tag_b))
    got = await _expect(h, c.n0, 2, t + 2)
    assert got[1][0] == t + 6


CASES = [same_shared_port, same_fma_port, two_fma_ports, fma_and_shared_same_cycle,
         fma_then_shared, two_words_two_cycles, two_words_one_cycle, later_and_rewritten,
         other_allocations, reallocated, alloc_with_set, clean_first, other_tag]


@cocotb.test()
async def test_vrf_ue_once(dut):
    h = ReportHarness(dut)
    geo = h.geo
    await h.start()
    await h.reset()
    await h.allocate_all()
    n = 0
    for trial in range(6):
        for case in CASES:
            await case(h, n % geo.cq_depth)
            n += 1
    await h.settle()
    s = h.stats
    dut._log.info("ue_once: %s", dict(s))
    assert s["ecc_ue_reports"] == len(h.reports) == h.rm.formed
    assert s["tagged_ue_reads"] >= 6 * 30
