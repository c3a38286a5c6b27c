"""Reset in flight (divide and square root chapter: the stage, the iteration
counter, the valid bits and the pending residue injections are control
state reset by rst_ni): an operation is accepted, and rst_ni is low for 1
to 3 cycles, k cycles later (in the recurrence, in the round stage, or with
the result held); some resets also find a residue injection armed. After
reset the lane is idle (in_ready_o high, out_valid_o low), never raises
out_valid_o or res_err_o for the operation or the injection it dropped,
and the next operations complete correctly."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import div_config as cfg
from div_harness import DivHarness, Gap, Inject
from div_stream import FMTS, StreamGen


async def reset_lane(h, cycles):
    d = h.dut
    for _ in range(cycles):
        await FallingEdge(d.clk)
        d.rst_ni.value = 0
        d.in_valid_i.value = 0
        d.flush_i.value = 0
        d.res_inj_i.value = 0
        await ReadOnly()
        h.cycle += 1
    await FallingEdge(d.clk)
    d.rst_ni.value = 1
    h.outstanding.clear()


@cocotb.test()
async def div_reset(dut):
    gen = StreamGen(salt=0x600)
    rng = random.Random(cfg.SEEDS["flush"] ^ 0x5E5E)
    h = DivHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    for n in range(40):
        fmt = rng.choice(FMTS)
        sqrt = rng.random() < 0.5
        lat = cfg.CHAPTER_LAT[fmt][int(sqrt)]
        if rng.random() < 0.3:
            await h.run([Inject(3)])
        op = gen.normal_op(fmt, sqrt, act=3)
        while not await h._cycle(op=op, ready=False):
            pass
        for _ in range(rng.randint(1, lat + 3)):
            await h._cycle(ready=False)
        await reset_lane(h, rng.randint(1, 3))
        await ReadOnly()
        if int(dut.out_valid_o.value) or not int(dut.in_ready_o.value):
            errors.append(f"reset {n}: after reset out_valid_o={int(dut.out_valid_o.value)} "
                          f"in_ready_o={int(dut.in_ready_o.value)}, expected 0 / 1")
        # a pulse before the reset (the check came first) is allowed; none after
        h.stats.res_err_pulses = []
        h.expect_pulses = [0, 0]
        await h.run([Gap(lat + 6)] + [gen.op(rng.choice(FMTS), rng.random() < 0.5)
                                      for _ in range(3)])
        if h.stats.res_err_pulses:
            errors.append(f"reset {n}: res_err_o pulsed after the reset "
                          f"{h.stats.res_err_pulses} (a dropped operation or an injection "
                          f"survived it)")
            h.stats.res_err_pulses = []
    cfg.finish(dut, "div_reset", h.stats, errors[:10])
