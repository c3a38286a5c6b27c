"""Overlapped lane pipeline (divide and square root chapter, Lane core:
Ports, Handshake, latency and abort, Pipeline), out_ready_i high:

- per format and operation, 12 iterating operations presented back to back
  (random modes, both halves active): each is accepted in the cycle its
  predecessor has two digits left, so acceptances are N cycles apart (N the
  iteration count), each takes exactly the latency L of the chapter's table
  from its acceptance, and iter_o is high in exactly 12 x N consecutive
  cycles (the recurrence starts a new element in the cycle after it finishes
  one);
- a long random stream of every format, operation, mode, active-half set
  and operand class (iterating, special, one special and one iterating
  half, no half active) back to back, out_ready_i high 70% of the cycles.

Every cycle the lane's in_ready_o (with an operation presented), out_valid_o
and iter_o are checked against the chapter's stage model
(div_stage_model), every result, flag and tag against the reference model
(softfloatpy, and the exact path for BF16) in acceptance order."""

import random

import cocotb

import div_config as cfg
import div_ref as ref
from div_overlap_harness import OverlapHarness
from div_stage_model import iterations
from div_stream import FMTS, StreamGen, mixed_op, special_op
from model import consts as C

N_BACK_TO_BACK = 12
RANDOM_OPS = 1500


def random_op(gen, rng):
    fmt = rng.choice(FMTS)
    sqrt = rng.random() < 0.5
    r = rng.random()
    if r < 0.5:
        return gen.normal_op(fmt, sqrt)
    if r < 0.7:
        return special_op(fmt, sqrt, rng)
    if r < 0.8 and fmt != C.FP64:
        return mixed_op(fmt, sqrt, gen, rng)
    return gen.op(fmt, sqrt)


@cocotb.test()
async def div_overlap(dut):
    gen = StreamGen(salt=0x700)
    rng = random.Random(cfg.SEEDS["mix"] ^ 0x0E0E)
    h = OverlapHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    lines = [f"{'format.op':12} {'N':>3} {'accept spacing':>15} {'latency':>8} "
             f"{'iter_o cycles':>14} {'busy %':>7}"]
    for fmt in FMTS:
        for sqrt in (False, True):
            ops = [gen.normal_op(fmt, sqrt, act=3) for _ in range(N_BACK_TO_BACK)]
            it0 = len(h.stats.iter_cycles)
            await h.stream(ops)
            lb = ref.label(fmt, sqrt)
            n = iterations(ops[0])
            acc = [h.accept_cycles.get(id(op)) for op in ops]
            lat = [h.valid_cycle.get(id(op), -1) - a if a is not None else None
                   for op, a in zip(ops, acc)]
            spacing = sorted({b - a for a, b in zip(acc, acc[1:])
                              if a is not None and b is not None})
            its = h.stats.iter_cycles[it0:]
            span = its[-1] - its[0] + 1 if its else 0
            want_l = cfg.CHAPTER_LAT[fmt][int(sqrt)]
            lines.append(f"{lb:12} {n:3d} {str(spacing):>15} "
                         f"{str(sorted(set(lat))):>8} {len(its):14d} "
                         f"{100.0 * len(its) / span if span else 0:7.1f}")
            if spacing != [n]:
                errors.append(f"{lb}: back-to-back acceptances {spacing} cycles apart, "
                              f"chapter: N = {n}")
            if set(lat) != {want_l}:
                errors.append(f"{lb}: latencies {sorted(set(lat))} back to back, chapter "
                              f"L = {want_l}")
            if len(its) != N_BACK_TO_BACK * n or span != len(its):
                errors.append(f"{lb}: iter_o high {len(its)} cycles over a span of {span}, "
                              f"chapter: {N_BACK_TO_BACK * n} consecutive")
    dut._log.info("back-to-back iterating operations, out_ready_i high:\n%s",
                  "\n".join(lines))
    h.p_ready = 0.7
    await h.stream([random_op(gen, rng) for _ in range(RANDOM_OPS)])
    dut._log.info("stage model differences: %s", dict(h.mismatches))
    cfg.finish(dut, "div_overlap", h.stats, errors)
