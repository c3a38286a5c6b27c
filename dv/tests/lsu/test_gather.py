"""Load-store unit: random indexed loads (gathers) mixed with unit-stride and
strided stores and loads, with AXI back-pressure and random VRF-port grants;
an index group whose producer has not yet written it (chaining)."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from gather_util import grant_noise, run_index_batches, write_index
from lsu_env import FUNCT_INDEXED, Geometry, Instr, random_access, random_gather, random_strided
from lsu_tb import (CONFIG, MEM_SIZE, SEED, TEST_TIMEOUT_US, backpressure, check_state,
                    run_program, setup)


def pick(geo):
    """One instruction of a batch: a gather, a unit-stride or a strided store."""
    def make(rng, sew):
        r = rng.random()
        if r < 0.5:
            return random_gather(rng, geo, MEM_SIZE, 0, 16, sew=sew)
        if r < 0.8:
            return random_access(rng, geo, "st", MEM_SIZE, 8)
        return random_strided(rng, geo, "st", 0x3000, 8)
    return make


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gather(dut):
    """Random gathers (duplicate, descending, 4 KB-spanning indexes) among
    random stores and loads; gathers wait for the older stores. Then a gather
    whose index beat is held unwritten by the scoreboard: no index read and no
    AR until it is released."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2100)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.ar_channel.set_pause_generator(backpressure(rng, 0.2))
    stop = [False]
    cocotb.start_soon(grant_noise(dut, rng, stop))
    n = int(os.environ.get("LSU_NRAND", "120")) // 3
    await run_index_batches(env, model, rng, pick(geo), n // 4)
    stop[0] = True
    await check_state(env, model, sub)

    # chaining: the first index beat's generation is not written
    g = Instr("ld", 8, 32, 1, min(8, geo.vlen // 32), 0, funct=FUNCT_INDEXED, vs2=16,
              idx=[(0x2000 + 0x100 * i) for i in range(min(8, geo.vlen // 32))])
    await write_index(env, model, g)
    g.par_vs2 = 0
    dut.sb_hold_slot.value = 16 * geo.bpr
    dut.sb_hold_gen.value = 0
    dut.sb_hold.value = 1
    n_ar = len(env.ar_log)
    task = cocotb.start_soon(run_program(env, model, [g]))
    await ClockCycles(dut.clk, 60)
    assert len(env.ar_log) == n_ar, "gather read memory before its index beat was written"
    assert g.cpl is None, "gather completed before its index beat was written"
    dut.sb_hold.value = 0
    await task
    assert len(env.ar_log) == n_ar + g.vl
    await check_state(env, model, sub)
