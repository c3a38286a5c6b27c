"""Random conversions on fixed seeds: cfg.RANDOM_PER_PAIR conversions for
every (source, destination) pair, every rounding mode, all pairs mixed in
consecutive cycles, with bubbles in 3% of the cycles."""

import random

import cocotb

import cvt_config as cfg
from cvt_harness import CvtHarness
from cvt_stream import CvtStream

P_BUBBLE = 0.03


@cocotb.test()
async def cvt_random(dut):
    items = CvtStream().items(cfg.RANDOM_PER_PAIR)
    bubbles = random.Random(cfg.SEEDS["mix"] ^ 0xB0B)
    h = CvtHarness(dut)
    await h.start()
    for it in items:
        if bubbles.random() < P_BUBBLE:
            await h.step(None)
        await h.step(it)
    await h.drain()
    cfg.finish(dut, "cvt_random", h.stats)
