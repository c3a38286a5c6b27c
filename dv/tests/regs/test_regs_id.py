"""Read-only identification: ID, VERSION, CFG0, CFG1; writes to them ignored."""

import cocotb

import regs_map as R
from regs_env import RegsEnv


@cocotb.test()
async def test_regs_id(dut):
    env = RegsEnv(dut)
    await env.start()
    c = env.cfg
    exp_cfg0 = (c["nmpu"] << 24) | ((c["vlen"] // 64) << 16) | (c["nfma"] << 8) | c["nlanes"]
    exp_cfg1 = (c["nwr"] << 24) | (c["nrd"] << 16) | (c["cq"] << 8) | c["cmdq"]
    expected = {R.ID: R.ID_VALUE, R.VERSION: R.VERSION_VALUE, R.CFG0: exp_cfg0,
                R.CFG1: exp_cfg1}
    for addr, exp in expected.items():
        got = await env.read(addr)
        assert got == exp, f"{addr:#x}: {got:#x} != {exp:#x}"
    for addr in expected:
        await env.write(addr, 0xFFFF_FFFF)
    for addr, exp in expected.items():
        assert await env.read(addr) == exp, f"{addr:#x} changed by a write"
