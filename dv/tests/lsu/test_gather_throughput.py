"""Load-store unit: sustained elements per cycle of gathers with random
indexes (FP32, LMUL 8, indexes spread over 48 KB) against a subordinate with
a fixed read latency of 100 cycles and of 10 cycles. Reports elements per
cycle from the first AR handshake to the last R beat and the most read
bursts outstanding; checks the data against the model and that the read
credits are all in use at the 100-cycle latency (several element reads in
flight at both)."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from gather_util import write_index
from lsu_env import FUNCT_INDEXED, Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, run_program, setup


async def gather_rate(dut, geo, rng, latency):
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=latency)
    vl = 8 * geo.vlen // 32
    prog = []
    for s in range(4):
        idx = [4 * rng.randrange(0x3000) for _ in range(vl)]
        g = Instr("ld", 8 * (s % 2), 32, 8, vl, 0, funct=FUNCT_INDEXED, vs2=16, idx=idx)
        prog.append(g)
    st = {"first_ar": None, "last_r": None, "beats": 0, "out": 0, "max_out": 0}

    async def watch():
        cyc = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cyc += 1
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                if st["first_ar"] is None:
                    st["first_ar"] = cyc
                st["out"] += 1
            if int(dut.m_axi_rvalid.value):
                st["last_r"] = cyc
                st["beats"] += 1
                if int(dut.m_axi_rlast.value):
                    st["out"] -= 1
            st["max_out"] = max(st["max_out"], st["out"])
    cocotb.start_soon(watch())
    # one index group for all four gathers: run them one after the other so
    # that each sees its own indexes, but issue each before the previous ends
    await write_index(env, model, prog[0])
    for g in prog[1:]:
        g.idx = prog[0].idx
    await run_program(env, model, prog)
    await check_state(env, model, sub)
    n = len(prog) * vl
    assert st["beats"] == n, f"{st['beats']} R beats for {n} elements"
    return n / (st["last_r"] - st["first_ar"] + 1), st["max_out"]


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gather_throughput(dut):
    geo = Geometry(CONFIG)
    for lat in (100, 10):
        rng = random.Random(SEED + 2300 + lat)
        rate, max_out = await gather_rate(dut, geo, rng, lat)
        dut._log.info(f"gather, read latency {lat}: {rate:.3f} elements per cycle, "
                      f"{max_out} read bursts outstanding at most")
        if lat == 100:
            # the latency needs more reads in flight than there are credits
            assert max_out == geo.nrd_out, f"latency {lat}: {max_out} bursts outstanding"
        else:
            assert max_out > 1, f"latency {lat}: one element read at a time"
