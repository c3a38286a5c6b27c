"""Flush: an operation is accepted, flush_i is raised for one cycle k cycles
later (out_ready_i low meanwhile, so the operation is in its recurrence or
holds its result), and no out_valid_o may follow for it; the next operation,
sent right after the flush, must complete correctly. k covers the first
cycles after acceptance to past the longest latency. Some flushes present a
new operation in the flush cycle itself, which the lane must drop as well
(divide and square root chapter); out_valid_o must be low in every flush
cycle."""

import random

import cocotb

import div_config as cfg
from div_harness import DivHarness, Flush, Gap
from div_stream import FMTS, StreamGen


@cocotb.test()
async def div_flush(dut):
    gen = StreamGen(salt=0x200)
    rng = random.Random(cfg.SEEDS["flush"])
    items = []
    for _ in range(25):
        for fmt in FMTS:
            for sqrt in (False, True):
                items.append(gen.op(fmt, sqrt))
                k = rng.choice([1, 2, 3]) if rng.random() < 0.3 else rng.randint(1, 70)
                extra = gen.op(rng.choice(FMTS), rng.random() < 0.5) if rng.random() < 0.3 \
                    else None
                items.append(Flush(k, with_op=extra))
                if rng.random() < 0.5:  # the next operation right after the flush
                    items.append(Gap(rng.randint(1, 3)))
                items.append(gen.op(rng.choice(FMTS), rng.random() < 0.5))
    h = DivHarness(dut, p_ready=0.9)
    await h.start()
    await h.run(items)
    h.check_pulses()
    errors = []
    if not h.stats.flushes["recurrence"]:
        errors.append("no flush met an operation in its recurrence")
    dut._log.info("flushes by state of the operation: %s", dict(h.stats.flushes))
    cfg.finish(dut, "div_flush", h.stats, errors)
