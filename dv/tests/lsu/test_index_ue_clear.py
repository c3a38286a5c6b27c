"""Load-store unit: an uncorrectable index beat machine-checks only the access
that read it. A gather or scatter whose first index beat is uncorrectable
either completes MCHECK ECC_UE (element 0) and is flushed by its machine
check, or is flushed while its second index beat is still unread (its flag
already raised); after either, clean unit-stride, strided and indexed loads
and stores complete OK, one at a time and back to back, and memory and the
register file match the model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from gather_util import write_index
from lsu_env import CAUSE_ECC_UE, FUNCT_INDEXED, FUNCT_STRIDED, Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, run_program, setup

VS2 = 16  # index group (two register beats of FP32 offsets and more)


def clean_accesses(geo, kind, base):
    """Unit-stride and strided accesses of clean memory from clean registers,
    each to its own address range; loads into v1 to v4, stores of v24."""
    vl = geo.vlen // 32
    out = []
    for k in range(3):
        vd = 1 + k if kind == "ld" else 24
        out.append(Instr(kind, vd, 32, 1, vl, base + 0x100 * k))
    vd = 4 if kind == "ld" else 24
    out.append(Instr(kind, vd, 32, 1, vl, base + 0x400, funct=FUNCT_STRIDED, stride=12))
    return out


def indexed(geo, kind, vd):
    vl = 2 * geo.bb // 4  # two index beats
    idx = [0x40 * i for i in range(vl)]
    base = 0x6000 if kind == "ld" else 0x7000
    return Instr(kind, vd, 32, 2, vl, base, funct=FUNCT_INDEXED, vs2=VS2, idx=idx)


async def wait_cpl(dut, ins, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if ins.cpl is not None:
            return


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_index_ue_clear(dut):
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2700)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    for kind in ("ld", "st"):
        for flushed in (False, True):
            bad = indexed(geo, kind, 8)
            await write_index(env, model, bad)
            dut.ue_en.value = 1
            dut.ue_slot.value = VS2 * geo.bpr
            if flushed:
                # the second index beat reads as not written: the access
                # cannot complete, and is flushed with its flag raised
                dut.sb_hold_slot.value = VS2 * geo.bpr + 1
                dut.sb_hold_gen.value = 0
                dut.sb_hold.value = 1
            n_aw = len(env.aw_log)
            await env.issue(bad)
            await wait_cpl(dut, bad, 60 if flushed else 300)
            if flushed:
                assert bad.cpl is None, f"{kind}: held access completed {bad.cpl}"
            else:
                assert bad.cpl == (0, 1, CAUSE_ECC_UE, 0), f"{kind}: {bad.cpl}"
            env.flush_req = True
            await ClockCycles(dut.clk, 50)
            dut.ue_en.value = 0
            dut.sb_hold.value = 0
            assert len(env.aw_log) == n_aw, "a flushed or machine-checked scatter reached AXI"
            if kind == "ld":
                # the destination of the flushed or machine-checked gather is
                # unspecified: restore it
                first = bad.vd * geo.bpr
                for s in range(first, first + 2 * geo.bpr):
                    await env.vrf_write(s, model.vrf[s * geo.bb:(s + 1) * geo.bb])
            tag = f"{kind} {'flushed' if flushed else 'machine-checked'}"
            dut._log.info("%s indexed access: clean accesses follow", tag)
            # one at a time, loads and stores
            for ins in clean_accesses(geo, "ld", 0x2000) + clean_accesses(geo, "st", 0x4000):
                await run_program(env, model, [ins])
            # back to back: pairs of loads, then a mix of loads and stores
            await run_program(env, model, clean_accesses(geo, "ld", 0x2800)[:2])
            await run_program(env, model, clean_accesses(geo, "ld", 0x2800) +
                              clean_accesses(geo, "st", 0x4800))
            # clean indexed accesses of both kinds
            for k in ("ld", "st"):
                ok = indexed(geo, k, 12)
                await write_index(env, model, ok)
                await run_program(env, model, [ok])
    await check_state(env, model, sub)
