"""Back-pressure on the overlapped lane's result port (divide and square
root chapter, Handshake, latency and abort: out_ready_i low holds the
output stage; the round and remain stages fill behind it, the recurrence
then holds its last digit with iter_o low, the prepare stage holds its
operation and in_ready_o drops; no operation is dropped or reordered, at
most five are inside the lane).

Operations of every format and operation (iterating, special, one special
half) are presented back to back while out_ready_i is low for long
stretches (up to 60 cycles) with short high runs, then high in 25% of the
cycles at random. Checked: the stage model every cycle (in_ready_o,
out_valid_o, iter_o), results, flags and tags in acceptance order against
the reference model, a held result unchanged until taken, and that the lane
was seen holding five operations (every stage full) at least
MIN_FULL times."""

import random

import cocotb

import div_config as cfg
from div_overlap_harness import OverlapHarness
from div_policies import Bursts, random_stream
from div_stream import StreamGen

MIN_FULL = 20


class Full:
    """out_ready_i policy wrapper that counts cycles with all five stages full."""

    def __init__(self, inner):
        self.inner = inner
        self.full = 0

    def __call__(self, h):
        if len(h.model.occupancy()) == 5:
            self.full += 1
        return self.inner(h)


@cocotb.test()
async def div_overlap_bp(dut):
    gen = StreamGen(salt=0xC00)
    rng = random.Random(cfg.SEEDS["backpressure"] ^ 0xB9)
    h = OverlapHarness(dut, ready_seed=cfg.SEEDS["backpressure"], p_ready=0.25)
    await h.start()
    pol = Full(Bursts(rng, p_low_run=0.3, max_low=60))
    for _ in range(8):
        await h.stream(random_stream(gen, rng, 40, p_special=0.3), ready_fn=pol)
    await h.stream(random_stream(gen, rng, 200, p_special=0.3))
    errors = []
    if pol.full < MIN_FULL:
        errors.append(f"the lane held five operations in {pol.full} cycles only "
                      f"(at least {MIN_FULL} wanted)")
    dut._log.info("cycles with five operations inside: %d; stage model differences %s",
                  pol.full, dict(h.mismatches))
    cfg.finish(dut, "div_overlap_bp", h.stats, errors)
