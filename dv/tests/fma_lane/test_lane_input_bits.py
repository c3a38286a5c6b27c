"""Unused input bits of the 16-bit formats.

For FP16 and BF16 (also widening) the source elements are bits [15:0] and
[47:32] of each operand word. This test fills bits [31:16] and [63:48] of a,
b and c (widening: of a and b only; the FP32 addend uses every bit of c) with
random bits; the results must equal those of the elements alone. It is
kept apart from the other tests so that a lane which requires those bits to
be zero fails here, with a clear reason, and nowhere else.
"""

import random

import cocotb

import lane_config as cfg
import lane_ref as ref
from lane_harness import LaneHarness, LaneItem
from operand_gen import make_gen

INPUTS_PER_FORMAT = 500
UNUSED_MASK = 0xFFFF_0000_FFFF_0000


@cocotb.test()
async def lane_unused_input_bits(dut):
    """16-bit formats ignore bits [31:16] and [63:48] of every 16-bit operand."""
    rng = random.Random(cfg.SEEDS["input_bits"])
    h = LaneHarness(dut)
    await h.start()
    for label in ("FP16", "BF16", "W_FP16", "W_BF16"):
        gen = make_gen(label, cfg.SEEDS["input_bits"] + len(label))
        positions = ref.SRC_POS[label]
        c_mask = UNUSED_MASK if ref.LABEL_ADD[label].width == 16 else 0
        for _ in range(INPUTS_PER_FORMAT):
            elems = [gen.triple() for _ in positions]
            words = ref.pack_triples(label, elems)
            item = LaneItem(label, rng.randrange(5), rng.random() < 0.5, rng.random() < 0.5,
                            rng.random() < 0.1, *words, note="junk in unused input bits")
            # Expected values were computed from the elements; now add the junk.
            item.a |= rng.getrandbits(64) & UNUSED_MASK
            item.b |= rng.getrandbits(64) & UNUSED_MASK
            item.c |= rng.getrandbits(64) & c_mask
            item.stim = item.pack()
            await h.step(item)
    await h.drain()
    cfg.finish(dut, "lane_unused_input_bits", h.stats)
