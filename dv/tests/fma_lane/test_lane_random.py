"""Biased random operands for every format, mixed back to back with bubbles.

The stream is cut into chunks. In each chunk every format has its own operand
generator, seeded from its named seed and the chunk number, and a separate
generator (the "mix" seed) chooses the format, rounding mode, sign variant
and bubbles of every cycle, so the stream mixes all formats and modes in
consecutive cycles. Each format receives cfg.RANDOM_TRIPLES element triples.
Chunks are generated, with their expected values, by a worker process while
the simulation runs; the stream does not depend on that (LANE_WORKERS=0
generates them in the simulation process instead).
"""

import multiprocessing
import os
import random

import cocotb

import lane_config as cfg
import lane_ref as ref
from lane_harness import LaneHarness, LaneItem
from operand_gen import make_gen

BUBBLE_PROBABILITY = 0.03
NO_ADD_PROBABILITY = 0.1
CHUNK_TRIPLES = 5000  # element triples per format in one chunk
SEED_STRIDE = 1_000_003


def chunk_items(args):
    """Lane inputs (None for a bubble) of one chunk of the random stream."""
    index, triples = args
    mix = random.Random(cfg.SEEDS["mix"] * SEED_STRIDE + index)
    gens = {
        label: make_gen(label, cfg.SEEDS[label] * SEED_STRIDE + index)
        for label in ref.LABELS
    }
    left = {label: triples for label in ref.LABELS}
    items = []
    while any(left.values()):
        labels = [lb for lb in ref.LABELS if left[lb] > 0]
        label = mix.choices(labels, [left[lb] for lb in labels])[0]
        positions = ref.SRC_POS[label]
        elems = [gens[label].triple() for _ in positions]
        left[label] = max(0, left[label] - len(positions))
        words = ref.pack_triples(label, elems)
        rm = mix.randrange(5)
        neg_prod = mix.random() < 0.5
        neg_add = mix.random() < 0.5
        no_add = mix.random() < NO_ADD_PROBABILITY
        note = "/".join(e[3] for e in elems)
        if mix.random() < BUBBLE_PROBABILITY:
            items.append(None)
        items.append(LaneItem(label, rm, neg_prod, neg_add, no_add, *words, note=note))
    return items


def chunk_plan(triples):
    plan = []
    index = 0
    while triples > 0:
        n = min(CHUNK_TRIPLES, triples)
        plan.append((index, n))
        triples -= n
        index += 1
    return plan


@cocotb.test()
async def lane_random(dut):
    """cfg.RANDOM_TRIPLES element triples per format, all formats mixed."""
    h = LaneHarness(dut)
    await h.start()
    plan = chunk_plan(cfg.RANDOM_TRIPLES)
    if int(os.environ.get("LANE_WORKERS", "1")) > 0:
        # A forked worker only computes Python data; it never touches the
        # simulator, and results come back in chunk order.
        with multiprocessing.get_context("fork").Pool(1) as pool:
            for items in pool.imap(chunk_items, plan):
                for item in items:
                    await h.step(item)
    else:
        for args in plan:
            for item in chunk_items(args):
                await h.step(item)
    await h.drain()
    cfg.finish(dut, "lane_random", h.stats)
