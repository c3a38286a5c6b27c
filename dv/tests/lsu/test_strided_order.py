"""Load-store unit: strided loads wait for every older store; loads wait for
older strided stores."""

import random

import cocotb

from lsu_env import FUNCT_STRIDED, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, store_then_load, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_strided_order(dut):
    """Strided loads wait for every older store; loads wait for older strided stores."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1300)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=2)
    # unit-stride store, then a strided load whose elements hit it although
    # [base, base + VL * SEW/8) does not
    st1 = Instr("st", 16, 32, 1, 4, 0x1000)
    ld1 = Instr("ld", 0, 32, 1, 4, 0x0F00, funct=FUNCT_STRIDED, stride=0x80)
    # strided store, then a unit-stride load of one of its elements
    st2 = Instr("st", 24, 64, 1, 3, 0x2000, funct=FUNCT_STRIDED, stride=0x100)
    ld2 = Instr("ld", 8, 64, 1, 1, 0x2200)
    # the stores cannot read their data (no VRF read grant) for a while: a
    # load that did not wait would read memory first
    await store_then_load(dut, env, model, ((st1, ld1), (st2, ld2)))
    dut._log.info(f"AR {env.ar_times} AW {env.aw_times}")
    await check_state(env, model, sub)
