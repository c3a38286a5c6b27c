"""Load-store unit: random segmented loads and stores (NF 2 to 8, SEW 8 to
64, every legal LMUL, unit stride with unaligned bases and 4 KB crossings,
strided with positive, negative and zero strides) mixed with ordinary
accesses; every NF and SEW pair at least once in each direction; the
reordering RAM with back-pressure on R and W and random VRF-port grants.
Memory and register file against the byte-level model of seg_util.py."""

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from lsu_env import Geometry, random_access
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, backpressure, check_state, run_program, setup
from seg_util import random_seg


async def grant_noise(dut, rng):
    while True:
        await RisingEdge(dut.clk)
        dut.rd_gnt_en.value = int(rng.random() < 0.8)
        dut.wr_gnt_en.value = int(rng.random() < 0.8)


@cocotb.test(timeout_time=TEST_TIMEOUT_US * 2, timeout_unit="us")
async def test_seg_random(dut):
    """Random segmented and ordinary loads and stores against the model."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2300)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.2))
    noise = cocotb.start_soon(grant_noise(dut, random.Random(SEED + 2301)))
    prog = []
    pairs = [(nf, sew) for nf in range(2, 9) for sew in (8, 16, 32, 64)]
    rng.shuffle(pairs)
    # loads write v0..v15, stores read v16..v31 (the harness reports every
    # beat ready, so a store must not read what a load of the program writes)
    for nf, sew in pairs:
        prog.append(random_seg(rng, geo, "ld", 0x100, 0x7000, 0, sew=sew, nf=nf))
        prog.append(random_seg(rng, geo, "st", 0x7000, 0xF000, 16, sew=sew, nf=nf))
    for _ in range(int(os.environ.get("LSU_NRAND", "120")) // 2):
        kind = rng.choice(("ld", "st"))
        base = 0 if kind == "ld" else 16
        if rng.random() < 0.7:
            prog.append(random_seg(rng, geo, kind, 0x100, 0xF000, base))
        else:
            prog.append(random_access(rng, geo, kind, 0xF000, base))
    await run_program(env, model, prog)
    noise.kill()
    dut.rd_gnt_en.value = 1
    dut.wr_gnt_en.value = 1
    await check_state(env, model, sub)
