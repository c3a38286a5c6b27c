"""Interrupt status (W1C) and enable: DONE from the core's done event, FAULT
from the safety manager; irq_*_o = status & enable, registered."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly

import regs_map as R
from regs_env import RegsEnv

DONE, FAULT = 1, 2


async def outputs(dut):
    await ReadOnly()
    return int(dut.irq_done_o.value), int(dut.irq_fault_o.value)


@cocotb.test()
async def test_regs_irq(dut):
    env = RegsEnv(dut)
    await env.start()
    assert await outputs(dut) == (0, 0)

    # DONE sets while disabled: status only
    await env.pulse(dut.done_evt_i)
    assert await env.read(R.IRQ_STATUS) == DONE
    assert await outputs(dut) == (0, 0), "interrupt while disabled"
    await env.write(R.IRQ_EN, DONE)
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (1, 0), "irq_done_o not raised when enabled"

    # FAULT from a fault report
    await env.pulse(dut.wdog_valid_i)
    assert await env.read(R.IRQ_STATUS) == DONE | FAULT
    assert await outputs(dut) == (1, 0)
    await env.write(R.IRQ_EN, DONE | FAULT)
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (1, 1)

    # W1C: clearing DONE leaves FAULT; writing 0 clears nothing
    await env.write(R.IRQ_STATUS, 0)
    assert await env.read(R.IRQ_STATUS) == DONE | FAULT
    await env.write(R.IRQ_STATUS, DONE)
    assert await env.read(R.IRQ_STATUS) == FAULT
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (0, 1)
    await env.write(R.IRQ_STATUS, FAULT)
    assert await env.read(R.IRQ_STATUS) == 0
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (0, 0)

    # disabling masks the output but keeps the status
    await env.pulse(dut.done_evt_i)
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (1, 0)
    await env.write(R.IRQ_EN, 0)
    await ClockCycles(dut.clk, 3)
    assert await outputs(dut) == (0, 0)
    assert await env.read(R.IRQ_STATUS) == DONE
