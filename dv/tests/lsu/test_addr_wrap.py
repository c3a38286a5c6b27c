"""Load-store unit: a unit-stride access that wraps at the top of the 32-bit
address space: its bursts wrap to address 0 and memory ordering sees the
wrapped bytes."""

import random

import cocotb

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, setup, store_then_load


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_addr_wrap(dut):
    """A store from 0xFFFFFFF0 over the top, then a load of address 0 (the
    wrapped part) while the store cannot read its data: the load must wait;
    then a load that wraps, after a store at address 0."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2100)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=2)
    st1 = Instr("st", 16, 32, 2, 2 * geo.vlen // 32, 0xFFFFFFF0)
    ld1 = Instr("ld", 0, 32, 1, 4, 0x0)
    st2 = Instr("st", 24, 64, 1, 2, 0x8)
    ld2 = Instr("ld", 8, 16, 1, geo.vlen // 16, 0xFFFFFFF8)
    await store_then_load(dut, env, model, ((st1, ld1), (st2, ld2)))
    wrapped = [a for _, a in env.ar_times] + [a for _, a in env.aw_times]
    assert 0 in [a & ~(geo.bb - 1) for a in wrapped], "no burst wrapped to address 0"
    await check_state(env, model, sub)
