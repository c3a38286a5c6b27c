"""Synchronous reset in the middle of traffic.

The pipeline is filled to every depth from one to eight inputs (with FP64
and 32/16-bit inputs, so that both the full-latency and the early outputs
are in flight), then reset is asserted for one to three cycles, with
in_valid_i held high on fresh inputs during the reset. No result of an input
before or during the reset may appear afterwards, and traffic after the
reset must again come out at exactly 6 (and 5) cycles with correct values.
"""

import random

import cocotb

import lane_config as cfg
import lane_ref as ref
from lane_harness import LaneHarness, LaneItem
from operand_gen import make_gen

ROUNDS = 48


@cocotb.test()
async def lane_reset_under_traffic(dut):
    """Reset at every pipeline fill level; in-flight results must vanish."""
    rng = random.Random(cfg.SEEDS["reset"])
    gens = {label: make_gen(label, cfg.SEEDS["reset"] + i)
            for i, label in enumerate(ref.LABELS)}

    def item():
        label = rng.choice(ref.LABELS)
        positions = ref.SRC_POS[label]
        elems = [gens[label].triple() for _ in positions]
        words = ref.pack_triples(label, elems)
        return LaneItem(label, rng.randrange(5), rng.random() < 0.5, rng.random() < 0.5,
                        rng.random() < 0.1, *words)

    h = LaneHarness(dut)
    await h.start()
    for rnd in range(ROUNDS):
        fill = 1 + rnd % 8
        for _ in range(fill):
            await h.step(item())
        cycles = 1 + rng.randrange(3)
        await h.reset(cycles, inputs=[item() for _ in range(cycles)])
        # traffic straight after the reset, some of it back to back
        for _ in range(rng.randrange(0, 10)):
            await h.step(item() if rng.random() < 0.8 else None)
    await h.drain()
    cfg.finish(dut, "lane_reset_under_traffic", h.stats)
