"""Load-store unit: random traffic with flushes: exactly the committed stores reach memory."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from lsu_env import Geometry, random_access
from lsu_tb import CONFIG, SEED, MEM_SIZE, setup, mem_image, backpressure, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_random_flush(dut):
    """Random traffic with flushes: exactly the committed stores reach memory."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1000)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.3))
    done = False

    async def flusher():
        while not done:
            await ClockCycles(dut.clk, rng.randint(20, 200))
            env.flush_req = True
    cocotb.start_soon(flusher())
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120"))):
        kind = rng.choice(["ld", "st"])
        ins = random_access(rng, geo, kind, 0x3000, 0 if kind == "ld" else 16)
        prog.append(ins)
        await env.issue(ins)
    done = True
    await ClockCycles(dut.clk, 2)
    assert await env.wait_all(), "program did not complete"
    committed = []
    for ins in env.prog:
        if ins.cpl is not None and getattr(ins, "committed", False):
            committed.append(ins)
    assert not env.errors, env.errors[:5]
    for ins in committed:
        if ins.kind == "st":
            model.store(ins)
    got = mem_image(sub)
    if got != bytes(model.mem):
        bad = [i for i in range(MEM_SIZE) if got[i] != model.mem[i]]
        raise AssertionError(f"memory differs at {len(bad)} bytes, first {bad[0]:#x}")
    dut._log.info(f"{len(committed)} of {len(env.prog)} instructions committed")
    assert 0 < len(committed) < len(env.prog)
