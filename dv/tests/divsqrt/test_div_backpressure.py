"""Heavy back-pressure: out_ready_i high in 15% of the cycles, and long
stretches low, so every result is held for many cycles before it leaves; a
held result that changes, or a new operation that overtakes it, is an error."""

import random

import cocotb

import div_config as cfg
from div_harness import DivHarness, Gap
from div_stream import FMTS, StreamGen


@cocotb.test()
async def div_backpressure(dut):
    gen = StreamGen(salt=0x100)
    rng = random.Random(cfg.SEEDS["backpressure"])
    items = []
    for _ in range(60):
        for fmt in FMTS:
            for sqrt in (False, True):
                items.append(gen.op(fmt, sqrt))
                if rng.random() < 0.2:
                    items.append(Gap(rng.randint(1, 30)))
    h = DivHarness(dut, ready_seed=cfg.SEEDS["backpressure"], p_ready=0.15)
    await h.start()
    await h.run(items)
    h.check_pulses()
    cfg.finish(dut, "div_backpressure", h.stats)
