"""Pipelining: a valid input every cycle for 2,000 cycles (every pair and
mode in turn), then input patterns with gaps (one on / one off, two on /
three off, isolated inputs); every output must appear exactly CVT_LAT cycles
after its input and out_valid_o must be low in every other cycle. Also
checks that reset clears the pipeline: inputs in flight when reset is
asserted never appear."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import cvt_config as cfg
import cvt_ref as ref
from cvt_harness import CvtHarness
from cvt_stream import CvtStream


@cocotb.test()
async def cvt_pipeline(dut):
    gen = CvtStream(salt=0x55)
    h = CvtHarness(dut)
    await h.start()
    n = 0
    for k in range(2000):  # back to back, pairs and modes in turn
        s, d = ref.PAIRS[k % len(ref.PAIRS)]
        await h.step(gen.item(s, d, rm=(k // len(ref.PAIRS)) % 5))
        n += 1
    for on, off in ((1, 1), (2, 3), (1, 7), (5, 1)):
        for rep in range(40):
            for _ in range(on):
                s, d = ref.PAIRS[(n * 7) % len(ref.PAIRS)]
                await h.step(gen.item(s, d))
                n += 1
            for _ in range(off):
                await h.step(None)
    await h.drain()
    errors = []
    # reset with inputs in flight: none of them may appear afterwards
    for k in range(h.lat):
        s, d = ref.PAIRS[k % len(ref.PAIRS)]
        await h.step(gen.item(s, d))
    dut.rst_ni.value = 0
    dut.stim_i.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_ni.value = 1
    for _ in range(h.lat + 5):
        await FallingEdge(dut.clk)
        if int(dut.resp_o.value) & 1:
            errors.append("out_valid_o after reset for an input accepted before it")
            break
    dut._log.info("%d inputs back to back and in gap patterns, latency %d", n, h.lat)
    cfg.finish(dut, "cvt_pipeline", h.stats, errors)
