"""FDOT4 beats of the lane: every operand pair, special and limit classes, random.

For each format pair (a, b: E4M3 or E5M2): a sweep of operand byte pairs
(every pair with LANE_DOT_STRIDE 1, a strided subset otherwise) at rotating
product positions, subnormal/NaN/infinity/zero products beside normal ones,
cancellation among the products and the addend, results near FP32 overflow
and underflow, and random beats (LANE_DOT_RANDOM per pair), in all five
rounding modes, with bubbles and FP32 FMA beats interleaved, so that an FDOT4
next to an FMA beat is checked too. Expected FDOT4 values come from
dv/model/fp8.py (dot_gen.py); without that model the test fails.
"""

import os
import random

import cocotb

import dot_gen as dg
import lane_config as cfg
import lane_ref as ref
from lane_harness import LaneHarness, LaneItem
from operand_gen import make_gen

DOT_RANDOM = int(os.environ.get("LANE_DOT_RANDOM", "2000"))
DOT_STRIDE = int(os.environ.get("LANE_DOT_STRIDE", "97"))
CLASS_BEATS = int(os.environ.get("LANE_DOT_CLASS", "300"))
SEED = 0x4F47_D074 + 0x1_0000_0000 * int(os.environ.get("LANE_SEED_SALT", "0"))
FMA_PROBABILITY = 0.05
BUBBLE_PROBABILITY = 0.03


def dot_items():
    """Lane inputs of the FDOT4 stream (FDOT4 items, FP32 FMA items, None)."""
    mix = random.Random(SEED)
    fma = make_gen("FP32", SEED + 1)
    halves = []
    for n, label in enumerate(ref.DOT_LABELS):
        g = dg.DotGen(label, SEED + 16 * n)
        work = [(label, g.pair_sweep(xa, xb, i % 4), "pair")
                for i, (xa, xb) in enumerate(dg.pair_grid(DOT_STRIDE, n))]
        for _ in range(CLASS_BEATS):
            work.append((label, g.specials(), "special"))
            work.append((label, g.cancellation(), "cancel"))
            work.append((label, g.near_limits(), "limit"))
        work += [(label, g.random_half(), "random") for _ in range(DOT_RANDOM)]
        halves += work
    mix.shuffle(halves)
    # Two halves of the same format pair per lane input.
    by_label = {label: [h for h in halves if h[0] == label] for label in ref.DOT_LABELS}
    items = []
    for label, hs in by_label.items():
        for i in range(0, len(hs) - 1, 2):
            lo, hi = hs[i], hs[i + 1]
            a, b, c = dg.pack_halves(lo[1], hi[1])
            items.append(dg.DotItem(label, mix.randrange(5), a, b, c,
                                    note=f"{lo[2]}/{hi[2]}"))
    mix.shuffle(items)
    stream = []
    for item in items:
        if mix.random() < BUBBLE_PROBABILITY:
            stream.append(None)
        if mix.random() < FMA_PROBABILITY:
            elems = [fma.triple() for _ in range(2)]
            words = ref.pack_triples("FP32", elems)
            stream.append(LaneItem("FP32", mix.randrange(5), False, False, False, *words,
                                   note="beside FDOT4"))
        stream.append(item)
    return stream


@cocotb.test()
async def lane_fdot4(dut):
    """FDOT4 against the FP8 reference model (dv/model/fp8.py)."""
    assert dg.fdot4_ref is not None, dg.MODEL_ERROR
    h = LaneHarness(dut)
    await h.start()
    for item in dot_items():
        await h.step(item)
    await h.drain()
    cfg.finish(dut, "lane_fdot4", h.stats)
