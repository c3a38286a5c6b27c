"""Dependent operations through the overlapped lane: each operation's
dividend or radicand is the previous operation's result, presented in the
cycle after that result was taken (the earliest a dependent operation can
exist), per format and operation, chains of 24 links, random modes, both
halves active (each half its own chain); the divisor is a fresh normal
value near one. Results that become special (zeros, infinities, NaNs) make
the following links exit early: in each division chain half 0 is divided
by zero in the middle link and both halves three quarters in, so the
chains go on with a special half beside an iterating one and then with
early-exit links only. Checked: the stage model every cycle, every result, flag and tag
against the reference model, and each link's latency from its acceptance
(L of the chapter's table, 4 for a link whose every active element is
special): with the lane empty the dependent operation is accepted at once
and takes the single-operation latency."""

import random

import cocotb

import div_config as cfg
import div_ref as ref
from div_harness import DivOp
from div_overlap_harness import OverlapHarness
from div_stage_model import iterates
from div_stream import FMTS, StreamGen

LINKS = 24


@cocotb.test()
async def div_dependent(dut):
    gen = StreamGen(salt=0x900)
    rng = random.Random(cfg.SEEDS["mix"] ^ 0xDE)
    h = OverlapHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    counts = {"iterating": 0, "early exit": 0}
    for fmt in FMTS:
        for sqrt in (False, True):
            op = gen.normal_op(fmt, sqrt, act=3)
            for link in range(LINKS):
                start = h.cycle
                await h.stream([op], tail=0)
                a = h.accept_cycles.get(id(op))
                want = cfg.CHAPTER_LAT[fmt][int(sqrt)] if iterates(op) else cfg.SPECIAL_LAT
                counts["iterating" if iterates(op) else "early exit"] += 1
                if a is None or a != start + 1:
                    errors.append(f"{op.text()}: accepted in cycle {a}, presented in "
                                  f"{start + 1} to an empty lane")
                elif h.valid_cycle.get(id(op), -1) - a != want:
                    errors.append(f"{op.text()}: latency {h.valid_cycle.get(id(op), -1) - a}, "
                                  f"chapter {want}")
                y = gen.normal_op(fmt, False, act=3).y
                if not sqrt and link == LINKS // 2:  # half 0 divides by zero: infinite
                    y &= ~((1 << ref.ELEM_W[fmt]) - 1)
                if not sqrt and link == 3 * LINKS // 4:  # both halves from here on
                    y = 0
                op = DivOp(fmt, sqrt, rng.randrange(5), op.act, op.res, y, kind="dependent")
            await h.stream([])
    dut._log.info("dependent links: %s; stage model differences: %s", counts,
                  dict(h.mismatches))
    if not counts["early exit"]:
        errors.append("no dependent link exited early")
    cfg.finish(dut, "div_dependent", h.stats, errors[:20])
