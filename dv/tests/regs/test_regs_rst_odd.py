"""Reset of the core domain alone (rst_ni, prst_ni high) after an odd number
of completed register accesses, nothing outstanding (integration guide,
Clocks and resets): one write, three accesses ending with a write, one read,
three accesses ending with a read. After the reset the registers read their
reset values (CG_CTRL 0: the write before the reset is not performed again),
the first read returns the word of the register it addresses (ID after a
read of VERSION), and writes and reads go on against the model. Scenario
runner and model: regs_one_domain."""

import cocotb

import regs_map as R
from regs_env import RegsEnv
from regs_one_domain import OneDomainReset, rd, wr


@cocotb.test()
async def test_regs_rst_odd(dut):
    env = RegsEnv(dut)
    await env.start()
    s = OneDomainReset(env, "core")
    await s.run("one write", [wr(R.CG_CTRL, 1)], first=R.CG_CTRL)
    await s.run("last a write", [wr(R.IRQ_EN, 3), rd(R.VERSION), wr(R.CG_CTRL, 1)],
                first=R.CG_CTRL)
    await s.run("one read", [rd(R.VERSION)], first=R.ID)
    await s.run("last a read", [wr(R.CG_CTRL, 1), wr(R.WDOG_LIMIT, 0x0001_2345),
                                rd(R.VERSION)], first=R.ID)
    s.verdict()
