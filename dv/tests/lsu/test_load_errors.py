"""Load-store unit: SLVERR/DECERR on a read beat: lowest element with a byte in that beat."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import CAUSE_LOAD_DECERR, CAUSE_LOAD_SLVERR, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_load_errors(dut):
    """SLVERR/DECERR on a read beat: lowest element with a byte in that beat."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 200)
    bb = geo.bb
    base = 0x800 + 5
    # third bus beat of the access answers SLVERR, a later one DECERR
    err_beat = (base // bb + 2) * bb
    rd_err = {err_beat: 2, err_beat + 3 * bb: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=20, rd_err=rd_err)
    sew = 32
    vl = 8 * geo.vlen // sew
    ld = Instr("ld", 0, sew, 8, vl, base)
    await env.issue(ld)
    ld2 = Instr("ld", 8, 16, 1, geo.vlen // 16, 0x2000)
    await env.issue(ld2)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if ld.cpl is not None and ld2.cpl is not None:
            break
    assert ld.cpl is not None, "faulting load did not complete"
    exp_elem = (err_beat - base) // (sew // 8)
    assert ld.cpl[0] == 1 and ld.cpl[2] == CAUSE_LOAD_SLVERR, ld.cpl
    assert ld.cpl[3] == exp_elem, f"elem {ld.cpl[3]} expected {exp_elem}"
    assert ld2.cpl == (0, 0, 0, 0), ld2.cpl
    # a DECERR in the first beat of another load reports element 0
    env.flush_req = True
    await ClockCycles(dut.clk, 40)
    sub.rd_err[0x3000] = 3
    ld3 = Instr("ld", 0, 64, 1, geo.vlen // 64, 0x3000 + 3)
    await env.issue(ld3)
    for _ in range(500):
        await RisingEdge(dut.clk)
        if ld3.cpl is not None:
            break
    assert ld3.cpl == (1, 0, CAUSE_LOAD_DECERR, 0), ld3.cpl
    assert not env.errors, env.errors[:5]
