"""Reset of the register domain alone (prst_ni, rst_ni high) after an odd
number of completed register accesses, nothing outstanding (integration
guide, Clocks and resets): one LC_CTRL.ARM write and a diagnostic that ends
cleanly after it; three accesses ending with an IRQ_STATUS W1C write and a
command-done event after it; one read; three accesses ending with a read.
The registers live in the clk domain and keep their values: LC_STATUS reads
DONE (a second arming would read BUSY), IRQ_STATUS reads DONE (a second
clear would read 0), the first read returns the word of the register it
addresses (ID after a read of VERSION), and writes and reads go on against
the model. Scenario runner and model: regs_one_domain."""

import cocotb

import regs_map as R
from regs_env import RegsEnv
from regs_one_domain import DONE_EVT, LC_END, OneDomainReset, rd, wr


@cocotb.test()
async def test_regs_prst_odd(dut):
    env = RegsEnv(dut)
    await env.start()
    s = OneDomainReset(env, "reg")
    await s.run("one arming write", [wr(R.LC_CTRL, 1), LC_END], first=R.LC_STATUS)
    await s.run("last a W1C write", [DONE_EVT, wr(R.IRQ_EN, 1), rd(R.VERSION),
                                     wr(R.IRQ_STATUS, R.IRQ_DONE), DONE_EVT],
                first=R.IRQ_STATUS)
    await s.run("one read", [rd(R.VERSION)], first=R.ID)
    await s.run("last a read", [wr(R.CG_CTRL, 1), wr(R.WDOG_LIMIT, 0x0001_2345),
                                rd(R.VERSION)], first=R.ID)
    s.verdict()
