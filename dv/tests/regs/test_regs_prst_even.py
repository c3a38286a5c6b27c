"""Reset of the register domain alone (prst_ni, rst_ni high) after an even
number of completed register accesses, nothing outstanding (integration
guide, Clocks and resets): two accesses ending with an LC_CTRL.ARM write and
a diagnostic that ends cleanly after it; two ending with an IRQ_STATUS W1C
write and a command-done event after it; two ending with a read. The
registers live in the clk domain and keep their values (LC_STATUS DONE,
IRQ_STATUS DONE), the first read returns the word of the register it
addresses, and writes and reads go on against the model. Scenario runner and
model: regs_one_domain."""

import cocotb

import regs_map as R
from regs_env import RegsEnv
from regs_one_domain import DONE_EVT, LC_END, OneDomainReset, rd, wr


@cocotb.test()
async def test_regs_prst_even(dut):
    env = RegsEnv(dut)
    await env.start()
    s = OneDomainReset(env, "reg")
    await s.run("last an arming write", [wr(R.IRQ_EN, 3), wr(R.LC_CTRL, 1), LC_END],
                first=R.LC_STATUS)
    await s.run("last a W1C write", [DONE_EVT, wr(R.CG_CTRL, 1),
                                     wr(R.IRQ_STATUS, R.IRQ_DONE), DONE_EVT],
                first=R.IRQ_STATUS)
    await s.run("last a read", [wr(R.CG_CTRL, 1), rd(R.VERSION)], first=R.ID)
    s.verdict()
