"""Load-store unit: random strided and unit-stride mix (positive, negative and zero strides)."""

import os
import random

import cocotb

from lsu_env import Geometry, random_access, random_strided
from lsu_tb import CONFIG, SEED, setup, run_program, check_state, backpressure, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_strided(dut):
    """Random strided and unit-stride mix (positive, negative and zero strides)."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1100)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.2))
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120")) // 2):
        kind = rng.choice(["ld", "st"])
        base = 0 if kind == "ld" else 16
        if rng.random() < 0.7:
            prog.append(random_strided(rng, geo, kind, 0x3000, base))
        else:
            prog.append(random_access(rng, geo, kind, 0x3000, base))
    await run_program(env, model, prog)
    await check_state(env, model, sub)
