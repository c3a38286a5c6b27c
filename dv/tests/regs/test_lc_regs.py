"""Lane-compare state of the safety manager through the register block
(LC_CTRL, LC_STATUS, LC_PASSCNT, LC_RESULT), the bench driving issue's and
the pipes' pulses (lc_take, lc_diag, lc_end with the result summary,
lc_flush) and the lane_cmp fault port.

Expected values from the registers chapter (Lane-compare diagnostic) and the
safety manager chapter: after reset every register reads 0; arming reads
BUSY and clears LC_RESULT; a clean diagnostic reads DONE, adds one to
LC_PASSCNT and holds the summary with VALID; a mismatching one (a lane_cmp
report while running, or in the cycle of lc_end) reads DONE and MISMATCH and
leaves LC_PASSCNT; a flush before the end reads 0 and LC_RESULT 0; a
not-diagnosed instruction reads DONE and NOT_DIAG and LC_RESULT 0; an arming
write while busy is ignored; any write of LC_PASSCNT clears it; LC_RESULT
ignores writes. Not run here: the saturation of LC_PASSCNT (65,535
diagnostics) and a clear in the cycle of a clean end (the safety checker
asserts both rules)."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import regs_map as R
from regs_env import RegsEnv, info_bits

BUSY, DONE, MISMATCH, NOT_DIAG = 1, 2, 4, 8


def pack_res(passes, ppb, beat=0, pair=0, npass=0, res=0, flg=0):
    """ogv_safety_pkg::lc_res_t packed: {passes[7:0], ppb[2:0], beat[3:0],
    pair[2:0], pass[1:0], res_mis, flg_mis}."""
    return ((passes << 14) | (ppb << 11) | (beat << 7) | (pair << 4) | (npass << 2)
            | (res << 1) | flg)


def result_word(passes, ppb, beat=0, pair=0, npass=0, res=0, flg=0):
    """LC_RESULT as the registers chapter lays it out, VALID set."""
    return ((1 << 31) | (ppb << 20) | (flg << 19) | (res << 18) | (npass << 16)
            | (pair << 12) | (beat << 8) | passes)


async def take(env, diag):
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.lc_take_i.value = 1
    dut.lc_diag_i.value = int(diag)
    await FallingEdge(dut.clk)
    dut.lc_take_i.value = 0
    dut.lc_diag_i.value = 0


async def end(env, res, report=False, clear_cnt=False):
    """lc_end with the summary; with report, a lane_cmp report in the same cycle."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.lc_end_i.value = 1
    dut.lc_res_i.value = res
    if report:
        dut.other_info_i.value = info_bits(src=R.SRC_LANE_CMP)
        dut.lane_cmp_valid_i.value = 1
    await FallingEdge(dut.clk)
    dut.lc_end_i.value = 0
    dut.lc_res_i.value = 0
    dut.lane_cmp_valid_i.value = 0


async def expect(env, label, status, passcnt, result):
    st = await env.read(R.LC_STATUS)
    pc = await env.read(R.LC_PASSCNT)
    rs = await env.read(R.LC_RESULT)
    assert (st, pc, rs) == (status, passcnt, result), (
        f"{label}: LC_STATUS 0x{st:x} LC_PASSCNT {pc} LC_RESULT 0x{rs:08x}, expected "
        f"0x{status:x} {passcnt} 0x{result:08x}")
    env.dut._log.info(f"{label}: LC_STATUS 0x{st:x} LC_PASSCNT {pc} LC_RESULT 0x{rs:08x}")


async def arm(env, label, passcnt):
    await env.write(R.LC_CTRL, 1)
    await expect(env, f"{label} armed", BUSY, passcnt, 0)
    assert int(env.dut.lc_armed_o.value) == 1, f"{label}: lc_armed_o low after arming"


@cocotb.test()
async def test_lc_regs(dut):
    env = RegsEnv(dut)
    await env.start()
    rng = random.Random(31 + env.config)
    await expect(env, "reset", 0, 0, 0)

    # clean diagnostics: summaries of a four-pass and a two-pass instruction
    cnt = 0
    for k in range(3):
        passes, ppb = (4 * rng.randrange(1, 17), 4) if k % 2 == 0 else (2 * rng.randrange(1, 17), 2)
        label = f"clean {k} ({passes} passes, {ppb} per beat)"
        await arm(env, label, cnt)
        await take(env, True)
        await expect(env, f"{label} running", BUSY, cnt, 0)
        await env.write(R.LC_CTRL, 1)  # ignored while busy
        await expect(env, f"{label} armed again", BUSY, cnt, 0)
        await end(env, pack_res(passes, ppb))
        cnt += 1
        await expect(env, label, DONE, cnt, result_word(passes, ppb))

    # mismatch reported while running, then at the end (first pass fields)
    for k, at_end in enumerate((False, True)):
        f = dict(passes=rng.randrange(4, 65), ppb=4, beat=rng.randrange(16),
                 pair=2 * rng.randrange(2), npass=rng.randrange(4), res=1, flg=k)
        label = f"mismatch {'at the end' if at_end else 'while running'}"
        await arm(env, label, cnt)
        await take(env, True)
        if not at_end:
            await end_report_only(env)
        await end(env, pack_res(**f), report=at_end)
        await expect(env, label, DONE | MISMATCH, cnt, result_word(**f))
        await env.write(R.SAF_SYND, 1 << R.SRC_LANE_CMP)
        await env.write(R.SAF_CNT0 + 4 * R.SRC_LANE_CMP, 0)

    # arming clears LC_RESULT and LC_STATUS but not LC_PASSCNT
    await arm(env, "after mismatch", cnt)
    # flushed before the end: no result
    await take(env, True)
    await env.pulse(dut.lc_flush_i)
    await expect(env, "flushed", 0, cnt, 0)

    # not diagnosed (FP64 with one lane)
    await arm(env, "not diagnosed", cnt)
    await take(env, False)
    await expect(env, "not diagnosed", DONE | NOT_DIAG, cnt, 0)

    # a flush while armed keeps it armed; the next instruction takes it
    await arm(env, "flush while armed", cnt)
    await env.pulse(dut.lc_flush_i)
    await expect(env, "flush while armed", BUSY, cnt, 0)
    await take(env, True)
    await end(env, pack_res(8, 2))
    cnt += 1
    await expect(env, "after flush while armed", DONE, cnt, result_word(8, 2))

    # LC_RESULT is read-only; any write of LC_PASSCNT clears it
    await env.write(R.LC_RESULT, 0)
    await expect(env, "LC_RESULT written", DONE, cnt, result_word(8, 2))
    await env.write(R.LC_PASSCNT, 0xFFFF_FFFF, nbytes=1)
    await expect(env, "LC_PASSCNT cleared", DONE, 0, result_word(8, 2))
    assert cnt > 1


async def end_report_only(env):
    """A lane_cmp report while the diagnostic runs (not in the end cycle)."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.other_info_i.value = info_bits(src=R.SRC_LANE_CMP)
    dut.lane_cmp_valid_i.value = 1
    await FallingEdge(dut.clk)
    dut.lane_cmp_valid_i.value = 0
    await env.clk_fall(3)
