"""STATUS.WATCHDOG (register map, STATUS bit 3): set by a watchdog fault
report and held until software clears the source, the WATCHDOG bit of
SAF_SYND (W1C). Writing other SAF_SYND bits leaves it set; the front end's
own expiry indication (st_wdog_i, held until reset) does not keep it set once
the source is cleared; a new report sets it again."""

import cocotb
from cocotb.triggers import ClockCycles

import regs_map as R
from regs_env import RegsEnv

STATUS_WATCHDOG = 1 << 3


async def watchdog_status(env):
    return bool(await env.read(R.STATUS) & STATUS_WATCHDOG)


@cocotb.test()
async def test_regs_status(dut):
    env = RegsEnv(dut)
    await env.start()
    assert not await watchdog_status(env), "STATUS.WATCHDOG set after reset"

    # a watchdog expiry: the front end reports once and raises its indication
    dut.st_wdog_i.value = 1
    await env.pulse(dut.wdog_valid_i)
    await ClockCycles(dut.clk, 4)
    assert await watchdog_status(env), "STATUS.WATCHDOG not set by a watchdog report"
    assert await env.read(R.SAF_SYND) & (1 << R.SRC_WATCHDOG), "SAF_SYND.WATCHDOG not set"
    await ClockCycles(dut.pclk, 20)
    assert await watchdog_status(env), "STATUS.WATCHDOG not held"

    # clearing the other sources leaves it set
    await env.write(R.SAF_SYND, 0x3F & ~(1 << R.SRC_WATCHDOG))
    assert await watchdog_status(env), "STATUS.WATCHDOG cleared by another source's clear"

    # clearing the source clears it, although the front end's indication stays
    await env.write(R.SAF_SYND, 1 << R.SRC_WATCHDOG)
    assert not await watchdog_status(env), "STATUS.WATCHDOG not cleared with its source"
    await ClockCycles(dut.pclk, 10)
    assert not await watchdog_status(env), "STATUS.WATCHDOG set again without a report"

    # a new report sets it again
    await env.pulse(dut.wdog_valid_i)
    await ClockCycles(dut.clk, 4)
    assert await watchdog_status(env), "STATUS.WATCHDOG not set by a second report"
    await env.write(R.SAF_SYND, 1 << R.SRC_WATCHDOG)
    assert not await watchdog_status(env), "STATUS.WATCHDOG not cleared the second time"
