"""Residue injection in every phase of the overlapped lane (divide and
square root chapter, Residue check: a pulse on res_inj_i[h] arms the next
check of half h (a pulse in a check cycle is consumed by that check),
once, across operations and flushes; every iterated element
is checked exactly once, in the cycle after it leaves the round stage, with
res_err_o the cycle after and its tag on res_err_tag_o; the checks of an
operation in its round or check cycle at a flush are still reported, those
of operations in earlier stages are not made).

Streams of random iterating and special operations, every format and
operation, with idle gaps long enough to empty the lane, are presented
under out_ready_i bursts. Injections on half 0, half 1 or both are made
when the stage model shows the target phase occupied, targets in turn: A
(an operation in preparation), I (iteration), T (remain), R (round: the
check comes in the next cycle), O1 (a result in its check cycle: the
chapter has a pulse in a check cycle consumed by that check), Oh (a result
held by back-pressure, already checked: a later operation of that half
consumes the injection) and the empty lane. Every other stream also raises
flushes in every phase (as div_overlap_flush), so armed injections meet
flushes, injections fall in flush cycles, and an injection is made in every
cycle after a flush that found an operation in the round stage (that
operation's check cycle; at least MIN_LATE such). Checked every
cycle: the stage model, and res_err_o against the model's prediction (the
half, the cycle and the tag of the consuming operation, nothing else);
results against the reference model; each injection target met at least
MIN_PER_PHASE times, and nothing armed at the end (a final run of
iterating operations of both halves consumes what is left)."""

import random

import cocotb

import div_config as cfg
from div_overlap_harness import OverlapHarness
from div_policies import Both, Bursts, PhaseEvents, random_stream
from div_stream import FMTS, StreamGen

TARGETS = ("A", "I", "T", "R", "O1", "Oh", "idle")
LATE_TARGETS = ("late",)  # in the flushing streams only
INJECTIONS = 420
MIN_PER_PHASE = 30
MIN_LATE = 5


@cocotb.test()
async def div_overlap_residue(dut):
    gen = StreamGen(salt=0xB00)
    rng = random.Random(cfg.SEEDS["residue"] ^ 0x0B0B)
    h = OverlapHarness(dut)
    await h.start()
    inj = PhaseEvents(rng, TARGETS, INJECTIONS, "inject", p=0.3)
    late = PhaseEvents(rng, LATE_TARGETS, 10 ** 6, "inject")
    flusher = PhaseEvents(rng, ("A", "I", "T", "R", "O1", "Oh"), 10 ** 6, "flush",
                          min_occ=1, p=0.05)
    rounds = 0
    while inj.done < INJECTIONS and rounds < 300:
        rounds += 1
        policy = Both(inj, flusher, late) if rounds % 2 == 0 else Both(inj)
        await h.stream(random_stream(gen, rng, 30, p_gap=0.08), ready_fn=Bursts(rng),
                       event_fn=policy)
    # consume what is still armed: iterating operations of both halves
    await h.stream([gen.normal_op(f, s, act=3) for f in FMTS[1:] for s in (False, True)] * 2)
    errors = []
    for p in TARGETS:
        if h.inject_phases[p] < MIN_PER_PHASE:
            errors.append(f"only {h.inject_phases[p]} injections met phase {p} "
                          f"(at least {MIN_PER_PHASE} wanted)")
    if h.inject_phases["late"] < MIN_LATE:
        errors.append(f"only {h.inject_phases['late']} injections in the check cycle after a "
                      f"flush that found an operation in the round stage (at least {MIN_LATE})")
    if any(h.armed):
        errors.append(f"injections still armed at the end: {h.armed}")
    pulses = len(h.stats.res_err_pulses)
    if not pulses:
        errors.append("no res_err_o pulse at all")
    dut._log.info("injections %d (targets skipped %d; per occupied phase %s), pulses %d, "
                  "flushes %d (%s); stage model differences %s", inj.done, inj.skipped,
                  dict(h.inject_phases), pulses, len(h.flush_cycles), dict(h.flush_phases),
                  dict(h.mismatches))
    cfg.finish(dut, "div_overlap_residue", h.stats, errors)
