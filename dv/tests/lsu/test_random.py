"""Load-store unit: random unit-stride mix under AXI and VRF-port back-pressure,
against the reordering RAM (the test checks that it returned bursts out of AR
order, interleaved R beats of different IDs and returned the B responses of
different stores out of order)."""

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from lsu_env import Geometry, random_access
from lsu_tb import (CONFIG, SEED, setup, run_program, check_state, backpressure, order_counts,
                    b_order_count, TEST_TIMEOUT_US)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_random(dut):
    """Random unit-stride mix under AXI and VRF-port back-pressure."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 100)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.aw_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.ar_channel.set_pause_generator(backpressure(rng, 0.3))

    async def grant_noise():
        while True:
            await RisingEdge(dut.clk)
            dut.rd_gnt_en.value = int(rng.random() < 0.7)
            dut.wr_gnt_en.value = int(rng.random() < 0.7)
    cocotb.start_soon(grant_noise())
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120"))):
        kind = rng.choice(["ld", "st"])
        # loads write v0..v15, stores read v16..v31: no register hazards,
        # memory hazards in both directions
        prog.append(random_access(rng, geo, kind, 0x3000, 0 if kind == "ld" else 16))
    await run_program(env, model, prog)
    await check_state(env, model, sub)
    reordered, interleaved = order_counts(sub)
    assert reordered > 0 and interleaved > 0, \
        f"the RAM did not reorder: {reordered} bursts, {interleaved} beats"
    assert b_order_count(sub) > 0, "the RAM returned every B in order"
