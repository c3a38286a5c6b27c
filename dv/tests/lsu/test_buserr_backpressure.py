"""Load-store unit: write-response errors while the bus-error report is held
back: one report per failing store, in order, none lost, and no write burst
starts while a report is pending."""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from lsu_env import CAUSE_STORE_DECERR, CAUSE_STORE_SLVERR, Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_buserr_backpressure(dut):
    """Four stores with failing bursts between good ones, berr_ready low for
    300 cycles; then the reports drain and a later store still goes out."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 1700)
    wr_err = {0x1000: 2, 0x2000 + bb: 3, 0x3000: 2, 0x4000 + 2 * bb: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, wr_err=wr_err,
                                  b_latency=8)
    dut.berr_ready.value = 0
    vl = 2 * geo.vlen // 32
    stores = []
    for k, base in enumerate((0x1000, 0x1800, 0x2000, 0x2800, 0x3000, 0x3800, 0x4000)):
        stores.append(Instr("st", 16 + 2 * (k % 4), 32, 2, vl, base))
    bad = []

    async def watch():
        pending = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            aw = int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value)
            if aw and pending > 2:
                bad.append(env.cycle)
            pending = pending + 1 if int(dut.berr_valid.value) else 0
    cocotb.start_soon(watch())
    async def issue_all():
        for s in stores:
            await env.issue(s)
    # the store table fills while the report is held: issue in the background
    cocotb.start_soon(issue_all())
    await ClockCycles(dut.clk, 300)
    assert env.berrs == [], "a report was taken while berr_ready was low"
    dut.berr_ready.value = 1
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if env.issued == len(stores):
            break
    assert await env.wait_all(), "stores did not finish"
    await ClockCycles(dut.clk, 20)
    failing = [stores[0], stores[2], stores[4], stores[6]]
    causes = [CAUSE_STORE_SLVERR, CAUSE_STORE_DECERR, CAUSE_STORE_SLVERR, CAUSE_STORE_DECERR]
    exp = [(0x1000 + s.seq, s.seq, c) for s, c in zip(failing, causes)]
    assert env.berrs == exp, f"bus errors {env.berrs} expected {exp}"
    assert not bad, f"write bursts started while a report was pending, cycles {bad[:4]}"
    after = Instr("st", 24, 32, 1, 4, 0x5000)
    await env.issue(after)
    assert await env.wait_all(), "a store after the errors did not finish"
    assert env.aw_log[-1][0] == 0x5000
    assert not env.errors, env.errors[:5]
