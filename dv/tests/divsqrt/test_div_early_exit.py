"""Early-exit operations between iterating ones in the overlapped lane
(divide and square root chapter, Handshake, latency and abort: a special
operation waits until the recurrence stage is empty, so it never overtakes
an iterating one; special operations back to back are accepted one per
cycle; results leave in acceptance order), out_ready_i high, per format and
operation: iterating, special, iterating, three specials, iterating, a pair
with one special and one iterating half (32-bit formats), an operation with
no active half (32-bit formats), a special and an iterating one, presented
back to back, ten rounds.

Checked: the stage model every cycle (in_ready_o, out_valid_o, iter_o);
results, flags and tags in acceptance order against the reference model;
every special operation takes exactly L = 4 from its acceptance, and the
recurrence is empty (iter_o low) in the cycle after it is accepted; the
three specials back to back are accepted in consecutive cycles; a pair with
one iterating half takes the iterating latency."""

import random

import cocotb

import div_config as cfg
import div_ref as ref
from div_harness import DivOp
from div_overlap_harness import OverlapHarness
from div_stream import FMTS, StreamGen, mixed_op, special_op
from model import consts as C

ROUNDS = 10


def pattern(fmt, sqrt, gen, rng):
    it = lambda: gen.normal_op(fmt, sqrt)  # noqa: E731
    sp = lambda: special_op(fmt, sqrt, rng)  # noqa: E731
    ops = [it(), sp(), it(), sp(), sp(), sp(), it()]
    if fmt != C.FP64:
        n = gen.normal_op(fmt, sqrt, act=3)
        ops += [mixed_op(fmt, sqrt, gen, rng),
                DivOp(fmt, sqrt, n.rm, 0, n.x, n.y, kind="special")]
    return ops + [sp(), it()]


@cocotb.test()
async def div_early_exit(dut):
    gen = StreamGen(salt=0x800)
    rng = random.Random(cfg.SEEDS["mix"] ^ 0xEE)
    h = OverlapHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    for _ in range(ROUNDS):
        for fmt in FMTS:
            for sqrt in (False, True):
                ops = pattern(fmt, sqrt, gen, rng)
                await h.stream(ops)
                lb = ref.label(fmt, sqrt)
                iters = set(h.stats.iter_cycles)
                acc = [h.accept_cycles.get(id(op)) for op in ops]
                if None in acc:
                    errors.append(f"{lb}: an operation of the pattern was not accepted")
                    continue
                for op, a in zip(ops, acc):
                    lat = h.valid_cycle.get(id(op), -1) - a
                    want = cfg.SPECIAL_LAT if op.kind == "special" else \
                        cfg.CHAPTER_LAT[fmt][int(sqrt)]
                    if lat != want:
                        errors.append(f"{lb} {op.kind}: latency {lat}, chapter {want}")
                    if op.kind == "special" and a + 1 in iters:
                        errors.append(f"{lb}: iter_o high in the cycle after a special "
                                      f"operation was accepted (cycle {a + 1})")
                if acc[4] - acc[3] != 1 or acc[5] - acc[4] != 1:
                    errors.append(f"{lb}: specials back to back accepted in cycles "
                                  f"{acc[3:6]}, chapter: one per cycle")
    dut._log.info("stage model differences: %s", dict(h.mismatches))
    cfg.finish(dut, "div_early_exit", h.stats, errors[:20])
