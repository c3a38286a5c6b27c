"""Load-store unit: loads write a beat only when its old generation is written
and idle; stores read a beat only when written, with one read event per beat.
Generations are numbered modulo 4 (two bits per beat); the VRF write carries
the parity of the generation the load writes (old generation + 1)."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_scoreboard(dut):
    """Loads write a beat only when its old generation is written and idle,
    with the next generation; stores read a beat only when written, with one
    read event per beat."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 800)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    bpr = geo.bpr
    ld = Instr("ld", 4, 32, 2, 2 * geo.vlen // 32, 0x1000)
    ld_gen = [2, 3, 1, 0]  # generation before the load, per beat
    ld.par = sum(g << (2 * j) for j, g in enumerate(ld_gen))
    st = Instr("st", 20, 32, 2, 2 * geo.vlen // 32, 0x2000)
    st_gen = [1, 0, 2, 3]
    st.par = sum(g << (2 * j) for j, g in enumerate(st_gen))
    # hold beat 1 of the load (generation 3) and beat 3 of the store (generation 3)
    dut.sb_hold.value = 1
    dut.sb_hold_slot.value = 4 * bpr + 1
    dut.sb_hold_gen.value = 3
    await env.issue(ld)
    await ClockCycles(dut.clk, 60)
    slots = [s for _, s, _ in env.ld_wrs]
    assert 4 * bpr + 1 not in slots, "load wrote a held beat"
    assert slots == [4 * bpr], f"load writes {slots}: beats after the held one must wait"
    await RisingEdge(dut.clk)
    dut.sb_hold_slot.value = 20 * bpr + 3
    await ClockCycles(dut.clk, 20)
    assert ld.cpl == (0, 0, 0, 0), ld.cpl
    exp = [(4 * bpr + j, ((ld_gen[j] + 1) % 4) & 1) for j in range(4)]
    got = [(s, p) for _, s, p in env.ld_wrs]
    assert got == exp, f"load writes {got} expected {exp}"
    await env.issue(st)
    await ClockCycles(dut.clk, 40)
    assert len(env.st_evts) == 3, f"{len(env.st_evts)} store reads while beat 3 held"
    assert st.cpl is None, "store completed with a beat unread"
    await RisingEdge(dut.clk)
    dut.sb_hold.value = 0
    assert await env.wait_all()
    assert len(env.st_evts) == 4
    model.load(ld)
    model.store(st)
    await check_state(env, model, sub)
