"""Residue checks of the converter (misc and convert pipe chapter, Residue
checking and Injection; the harness's residue rules).

A correct converter never reports: every directed case and the bench's
random volume (cfg.RANDOM_PER_PAIR conversions per pair, every mode, 3%
bubbles, the random test's mix on seeds of its own) run with ``res_err_o``
and ``chk_err_o`` watched in every cycle; the conversions each checker
checked are counted.

For every checker (rounder, integer-to-FP normalizer, FP-to-integer path)
and slot, ROUNDS times: with the pipeline empty, one injection request
(``inj_i`` valid for one cycle), then a random stream of conversions that
the armed checker does not check in that slot (other kinds, the other slot
only, an inactive slot, 64-bit pairs for slot 1) and bubbles, then one it
checks, then more random conversions, some of which it would check again.
Exactly one ``res_err_o`` pulse of that slot with the checked conversion's
output (CVT_LAT cycles after its input) and one ``chk_err_o`` pulse of that
checker in the cycle after it; nothing else. Also: a second request before
any checked conversion replaces the first (only the second fires); reset
clears an armed injection (nothing fires after it); with slot 1 armed, a
run of 64-bit pairs (slot 1 unused) leaves it armed for the next 16- or
32-bit conversion with slot 1 active."""

import random

import cocotb

import case_table
import cvt_config as cfg
import cvt_ref as ref
from cvt_harness import CHK_NAMES, CvtHarness, CvtItem, checks
from cvt_stream import CvtStream

ROUNDS = 12


def pairs_checked(chk, slot):
    return [(s, d) for s, d in ref.PAIRS
            if checks(chk, slot, s, d, 3)]


class Gen:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.stream = CvtStream(salt=seed & 0xFF)

    def item(self, s, d, act=None):
        it = self.stream.item(s, d)
        if act is None:
            return it
        return CvtItem(s, d, it.rm, act, it.src)

    def unchecked(self, chk, slot):
        """A random conversion that checker chk of slot does not check."""
        while True:
            s, d = self.rng.choice(ref.PAIRS)
            it = self.item(s, d)
            if not checks(chk, slot, s, d, it.act):
                return it

    def checked(self, chk, slot):
        s, d = self.rng.choice(pairs_checked(chk, slot))
        act = 1 << slot | (self.rng.getrandbits(1) << (1 - slot) if ref.two_slots(s, d) else 0)
        return self.item(s, d, act)


async def run_round(h, g, chk, slot):
    n0 = len(h.taken)
    await h.step(None, inj=(chk, slot))
    for _ in range(g.rng.randrange(0, 8)):
        await h.step(g.unchecked(chk, slot) if g.rng.random() < 0.8 else None)
    await h.step(g.checked(chk, slot))
    for _ in range(g.rng.randrange(2, 10)):
        s, d = g.rng.choice(ref.PAIRS)
        await h.step(g.item(s, d) if g.rng.random() < 0.9 else None)
    await h.drain()
    return len(h.taken) - n0


@cocotb.test()
async def cvt_residue(dut):
    g = Gen(cfg.SEEDS["mix"] ^ 0x5E5)
    h = CvtHarness(dut, residue=True)
    await h.start()
    errors = []
    # no injection: the directed cases and the random volume report nothing
    for it in case_table.load_dir(cfg.CASES_DIR):
        await h.step(it)
    bubbles = random.Random(cfg.SEEDS["mix"] ^ 0x5E6)
    for it in CvtStream(salt=0x5E).items(cfg.RANDOM_PER_PAIR):
        if bubbles.random() < 0.03:
            await h.step(None)
        await h.step(it)
    await h.drain()
    clean = dict(h.stats.checked)
    dut._log.info("no injection: %s conversions checked per checker, %d residue errors",
                  ", ".join(f"{CHK_NAMES[k]} {n}" for k, n in sorted(clean.items())),
                  h.stats.residue_errors)
    fired = {}
    for chk in range(3):
        for slot in (0, 1):
            if not pairs_checked(chk, slot):
                continue
            for _ in range(ROUNDS):
                n = await run_round(h, g, chk, slot)
                if n != 1:
                    errors.append(f"{CHK_NAMES[chk]} slot {slot}: {n} injections taken in a "
                                  f"round (testbench)")
            fired[(chk, slot)] = ROUNDS
    # a second request replaces one not yet taken
    # (pairs whose checked conversions are disjoint)
    for chk, slot, chk2, slot2 in ((0, 0, 2, 1), (2, 1, 1, 0), (1, 1, 2, 0)):
        await h.step(None, inj=(chk, slot))
        await h.step(None)
        await h.step(None, inj=(chk2, slot2))
        for _ in range(4):
            await h.step(g.checked(chk, slot))  # would have taken the first
        await h.step(g.checked(chk2, slot2))
        await h.drain()
    # reset clears an armed injection
    await h.step(None, inj=(0, 0))
    await h.reset()
    for _ in range(30):
        await h.step(g.checked(0, 0))
    await h.drain()
    # slot 1 armed: 64-bit pairs leave it armed
    await h.step(None, inj=(0, 1))
    for _ in range(20):
        s, d = g.rng.choice([p for p in ref.PAIRS if not ref.two_slots(*p)])
        await h.step(g.item(s, d, act=3))
    await h.step(g.checked(0, 1))
    await h.drain()
    dut._log.info("injections taken: %d (%s)", len(h.taken),
                  ", ".join(f"{CHK_NAMES[k]} slot {s}: {n}" for (k, s), n in fired.items()))
    cfg.finish(dut, "cvt_residue", h.stats, errors)
