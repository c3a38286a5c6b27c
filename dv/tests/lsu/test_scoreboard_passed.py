"""Load-store unit: a load writes a beat whose old generation reads as not
written and busy when the scoreboard reports that the load has passed its
checks (a younger writer of the beat has issued since), and waits while it
does not."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_scoreboard_passed(dut):
    """The write check of a load beat is met by either the old generation's
    flags or the scoreboard's checked report of the load's generation."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 810)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    bpr = geo.bpr
    ld = Instr("ld", 8, 32, 2, 2 * geo.vlen // 32, 0x1400)
    ld_gen = [1, 0, 3, 2]  # generation before the load, per beat (modulo 4)
    ld.par = sum(g << (2 * j) for j, g in enumerate(ld_gen))
    held = 8 * bpr + 2
    dut.sb_hold.value = 1
    dut.sb_hold_slot.value = held
    dut.sb_hold_gen.value = ld_gen[2]
    dut.sb_hold_passed.value = 0
    await env.issue(ld)
    await ClockCycles(dut.clk, 60)
    slots = [s for _, s, _ in env.ld_wrs]
    assert slots == [8 * bpr, 8 * bpr + 1], f"load writes {slots} while beat 2 is held"
    assert ld.cpl is None, "load completed with a beat unwritten"
    # The younger writer's issue has reused the old generation's flags; the
    # scoreboard reports the load's own generation as checked.
    await RisingEdge(dut.clk)
    dut.sb_hold_passed.value = 1
    await ClockCycles(dut.clk, 20)
    assert ld.cpl == (0, 0, 0, 0), ld.cpl
    exp = [(8 * bpr + j, ((ld_gen[j] + 1) % 4) & 1) for j in range(4)]
    got = [(s, p) for _, s, p in env.ld_wrs]
    assert got == exp, f"load writes {got} expected {exp}"
    await RisingEdge(dut.clk)
    dut.sb_hold.value = 0
    dut.sb_hold_passed.value = 0
    assert await env.wait_all()
    model.load(ld)
    await check_state(env, model, sub)
