"""Load-store unit: a misaligned strided element is a precise trap at the lowest
faulting element; only elements below it are read, a store reaches no AXI channel."""

import random

import cocotb

from lsu_env import CAUSE_LOAD_SLVERR, CAUSE_MISALIGNED, FUNCT_STRIDED, Geometry, Instr
from lsu_tb import CONFIG, SEED, check_state, run_checked, setup, TEST_TIMEOUT_US


def beats_below(ins, elem, bb):
    """Bus beats holding a byte of an element below elem."""
    esz = ins.sew // 8
    return {(a + k) // bb for a in ins.elem_addrs()[:elem] for k in range(esz)}


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_strided_misaligned(dut):
    """Misaligned base (element 0) and misaligned stride (element 1), loads and
    stores; with a misaligned stride, element 0 is read first, so a read error
    on it is the lowest fault; a single element ignores the stride."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 1200)
    rd_err = {0x3000: 2}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, rd_err=rd_err)
    cases = [
        (Instr("ld", 0, 32, 1, 4, 0x102, funct=FUNCT_STRIDED, stride=8), (CAUSE_MISALIGNED, 0)),
        (Instr("ld", 0, 64, 1, 2, 0x100, funct=FUNCT_STRIDED, stride=12), (CAUSE_MISALIGNED, 1)),
        (Instr("st", 16, 16, 1, 3, 0x101, funct=FUNCT_STRIDED, stride=2), (CAUSE_MISALIGNED, 0)),
        (Instr("st", 16, 32, 1, 5, 0x100, funct=FUNCT_STRIDED, stride=-6), (CAUSE_MISALIGNED, 1)),
        # element 0 answers SLVERR: lower than the misaligned element 1
        (Instr("ld", 8, 32, 1, 3, 0x3000, funct=FUNCT_STRIDED, stride=6), (CAUSE_LOAD_SLVERR, 0)),
        # one element: the stride does not matter
        (Instr("ld", 8, 32, 1, 1, 0x204, funct=FUNCT_STRIDED, stride=3), None),
    ]
    for ins, exp in cases:
        n_ar, n_aw = len(env.ar_log), len(env.aw_log)
        await run_checked(env, model, [ins], [], rd_err)
        if exp is None:
            continue
        assert ins.cpl[2:] == exp, f"{ins}: {ins.cpl}"
        if ins.kind == "ld":
            # the elements below the first misaligned one are read, no other
            esz = ins.sew // 8
            mis = next(i for i, a in enumerate(ins.elem_addrs()) if a % esz)
            ok = beats_below(ins, mis, bb)
            got = {a // bb + j for a, n, _ in env.ar_log[n_ar:] for j in range(n)}
            assert got == ok, f"{ins}: bus beats {sorted(got)} read, expected {sorted(ok)}"
        assert len(env.aw_log) == n_aw, f"{ins}: a faulted store reached AW"
    await check_state(env, model, sub)
