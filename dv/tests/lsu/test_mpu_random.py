"""Load-store unit: random MPU regions against random unit-stride and strided
loads and stores under AXI and VRF-port back-pressure."""

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from lsu_env import Geometry, Region, random_access, random_strided
from lsu_tb import (CONFIG, SEED, backpressure, check_state, run_checked, set_regions, setup,
                    TEST_TIMEOUT_US)


def random_regions(rng, n, span):
    out = []
    for _ in range(n):
        base = rng.randrange(0, span)
        if rng.random() < 0.5:
            base &= ~0x3F
        limit = min(span + 0x400, base + rng.randint(0, span // 2))
        out.append(Region(base, limit, en=rng.random() < 0.85, rd=rng.random() < 0.8,
                          wr=rng.random() < 0.7))
    return out


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_mpu_random(dut):
    """Region sets change every 20 instructions; the model of the test gives the
    expected fault of every access; faulting ones are flushed."""
    geo = Geometry(CONFIG)
    nmpu = 8 if CONFIG == 0 else 2
    rng = random.Random(SEED + 1500)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.ar_channel.set_pause_generator(backpressure(rng, 0.2))

    async def grant_noise():
        while True:
            await RisingEdge(dut.clk)
            dut.rd_gnt_en.value = int(rng.random() < 0.8)
            dut.wr_gnt_en.value = int(rng.random() < 0.8)
    cocotb.start_soon(grant_noise())
    n = int(os.environ.get("LSU_NRAND", "120"))
    faults = 0
    for chunk in range(0, n, 20):
        regions = random_regions(rng, nmpu, 0x3000)
        await set_regions(env, regions)
        prog = []
        for _ in range(min(20, n - chunk)):
            kind = rng.choice(["ld", "st"])
            base = 0 if kind == "ld" else 16
            if rng.random() < 0.4:
                prog.append(random_strided(rng, geo, kind, 0x3000, base))
            else:
                prog.append(random_access(rng, geo, kind, 0x3000, base))
        faults += len(await run_checked(env, model, prog, regions))
    dut._log.info(f"{faults} of {n} accesses faulted")
    assert 0 < faults < n
    await check_state(env, model, sub)
