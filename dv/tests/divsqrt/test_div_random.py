"""Random operand pairs on fixed seeds: cfg.RANDOM_ELEMS elements per format
and operation, all formats, operations and rounding modes mixed in one
stream, with random back-pressure (out_ready_i high 80% of the cycles)."""

import cocotb

import div_config as cfg
from div_harness import DivHarness
from div_stream import StreamGen


@cocotb.test()
async def div_random(dut):
    items = StreamGen().stream(cfg.RANDOM_ELEMS)
    h = DivHarness(dut, p_ready=0.8)
    await h.start()
    await h.run(items)
    h.check_pulses()
    cfg.finish(dut, "div_random", h.stats)
