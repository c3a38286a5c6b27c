"""Reset of one clock domain alone after an even number of completed
register accesses, nothing outstanding (integration guide, Clocks and
resets); each case starts from a reset of both domains:

1. rst_ni alone (4 clk cycles, 60 after the last access) after a read of
   VERSION and a write CG_CTRL = 1: CG_CTRL reads 0 twice (reset value), ID
   0x4F475646.
2. rst_ni alone after CG_CTRL = 1 and a read of VERSION: a read of ID right
   after the release reads 0x4F475646, CG_CTRL 0.
3. prst_ni alone (5 pclk cycles) after CG_CTRL = 1 and LC_CTRL = 1 (ARM)
   with a diagnosed FP32 ADD completed after it: LC_STATUS DONE, LC_PASSCNT
   1, CG_CTRL 1 (the registers keep their values).
4. prst_ni alone after CG_CTRL = 1 and a read of VERSION: ID 0x4F475646,
   CG_CTRL 1.

Expected values from the registers chapter (Register map, Lane-compare
diagnostic); the commands against the model."""

import pyuvm

from env.ogv_domain_reset_base import OgvDomainResetBase
from model import cg as G
from model import consts as C


@pyuvm.test()
class TestResetAloneEven(OgvDomainResetBase):
    async def body(self):
        label = "1. VERSION read and CG_CTRL written, then rst_ni alone"
        await self.expect_reg(f"{label}, before the reset", C.REG_VERSION, C.OGV_VERSION)
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        await self.core_reset_alone(label)
        await self.cycles(300)
        for k in range(2):
            await self.expect_reg(f"{label}, read {k + 1}", G.REG_CG_CTRL, 0)
        await self.expect_reg(label, C.REG_ID, C.OGV_ID)

        label = "2. CG_CTRL written and VERSION read, then rst_ni alone"
        await self.reset_dut(cycles=16)
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        await self.expect_reg(f"{label}, before the reset", C.REG_VERSION, C.OGV_VERSION)
        await self.core_reset_alone(label)
        await self.expect_reg(f"{label}, right after the release", C.REG_ID, C.OGV_ID)
        await self.expect_reg(label, G.REG_CG_CTRL, 0)

        label = "3. CG_CTRL written and LC_CTRL.ARM with a diagnosed ADD, then prst_ni alone"
        await self.reset_dut(cycles=16)
        await self.load_operands()
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        await self.reg_write(C.REG_LC_CTRL, C.LC_ARM)
        await self.fma_add(vd=3, htag=0x300)
        await self.reg_reset_alone(label)
        await self.expect_reg(label, C.REG_LC_STATUS, C.LC_DONE)
        await self.expect_reg(label, C.REG_LC_PASSCNT, 1)
        await self.expect_reg(label, G.REG_CG_CTRL, G.CG_DIS)

        label = "4. CG_CTRL written and VERSION read, then prst_ni alone"
        await self.reset_dut(cycles=16)
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        await self.expect_reg(f"{label}, before the reset", C.REG_VERSION, C.OGV_VERSION)
        await self.reg_reset_alone(label)
        await self.expect_reg(f"{label}, first read", C.REG_ID, C.OGV_ID)
        await self.expect_reg(label, G.REG_CG_CTRL, G.CG_DIS)
        await self.load_operands()
        await self.fma_add(vd=5, htag=0x320)
