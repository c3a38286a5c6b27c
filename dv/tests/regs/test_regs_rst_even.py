"""Reset of the core domain alone (rst_ni, prst_ni high) after an even number
of completed register accesses, nothing outstanding (integration guide,
Clocks and resets): two accesses ending with a write, two ending with a
read, four ending with a read. After the reset the registers read their
reset values, the first read returns the word of the register it addresses,
and writes and reads go on against the model. Scenario runner and model:
regs_one_domain."""

import cocotb

import regs_map as R
from regs_env import RegsEnv
from regs_one_domain import OneDomainReset, rd, wr


@cocotb.test()
async def test_regs_rst_even(dut):
    env = RegsEnv(dut)
    await env.start()
    s = OneDomainReset(env, "core")
    await s.run("last a write", [wr(R.IRQ_EN, 3), wr(R.CG_CTRL, 1)], first=R.CG_CTRL)
    await s.run("last a read", [wr(R.CG_CTRL, 1), rd(R.VERSION)], first=R.ID)
    await s.run("four, last a read", [rd(R.ID), wr(R.AXI_TIMEOUT, 0x0000_4321),
                                      wr(R.CG_CTRL, 1), rd(R.VERSION)], first=R.ID)
    s.verdict()
