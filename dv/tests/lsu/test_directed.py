"""Load-store unit: aligned, unaligned, one-beat and partial-lane loads and stores."""

import random

import cocotb

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, run_program, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_directed(dut):
    """Aligned, unaligned, one-beat and partial-lane loads and stores."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED)
    env, model, sub = await setup(dut, geo, rng)
    bb = geo.bb
    prog = []
    cases = [
        (32, 1, geo.vlen // 32, 0x100),           # one register, aligned
        (32, 1, geo.vlen // 32, 0x203),           # unaligned
        (16, 1, 3, 0x305),                        # inside one bus beat, partial lane
        (16, 1, 1, 0x300 + bb - 2),               # last bytes of a bus beat
        (64, 8, 8 * geo.vlen // 64, 0x1000 - 40),  # group of 8 across 4 KB
        (32, 2, 5, 0x777),                        # partial lane at the tail
        (16, 4, 4 * geo.vlen // 16, 0x2001),      # LMUL 4, one-byte offset
        (64, 1, 1, 0x3000 + bb - 8),
    ]
    for i, (sew, lmul, vl, addr) in enumerate(cases):
        prog.append(Instr("ld", (8 * (i % 2)), sew, lmul, vl, addr))
        prog.append(Instr("st", 16 + 8 * (i % 2), sew, lmul, vl, addr + 0x4000 + 3 * i))
    await run_program(env, model, prog)
    await check_state(env, model, sub)
