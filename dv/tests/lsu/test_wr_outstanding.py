"""Load-store unit: with slow write responses the write bursts in flight reach
the configuration's limit and never pass it; B and R are always accepted."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, check_state, run_program, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_wr_outstanding(dut):
    """Twelve LMUL-8 stores and loads between them, B after 200 cycles: the
    outstanding AW count reaches nwr_out, and RREADY and BREADY stay high."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1900)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=30, b_latency=200)
    st = {"out": 0, "max": 0, "not_ready": 0}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                st["out"] += 1
            if int(dut.m_axi_bvalid.value):
                st["out"] -= 1
            st["max"] = max(st["max"], st["out"])
            if not (int(dut.m_axi_rready.value) and int(dut.m_axi_bready.value)):
                st["not_ready"] += 1
    cocotb.start_soon(watch())
    vl = 8 * geo.vlen // 64
    prog = []
    for k in range(12):
        prog.append(Instr("st", 16 + 8 * (k % 2), 64, 8, vl, 0x1000 + k * 0x400))
        prog.append(Instr("ld", 8 * (k % 2), 64, 8, vl, 0x8000 + k * 0x400))
    await run_program(env, model, prog)
    await check_state(env, model, sub)
    assert st["max"] == geo.nwr_out, f"{st['max']} write bursts outstanding at most"
    assert st["not_ready"] == 0, "RREADY or BREADY low"
