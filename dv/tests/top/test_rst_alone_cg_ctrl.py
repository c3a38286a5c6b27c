"""Reset of the core domain alone after a register write, nothing
outstanding (integration guide, Clocks and resets): after a reset of both
domains, one write CG_CTRL = 1 (OKAY); 60 clk cycles later rst_ni alone for 4
clk cycles (prst_ni high); 300 clk cycles later two reads of CG_CTRL read 0,
its reset value (registers chapter, Register map: the write is not performed
again in the core). Then CG_CTRL = 1 and 0 read back, ID reads 0x4F475646,
and an FP32 load and ADD run against the model (the end-of-test register
dump too)."""

import pyuvm

from env.ogv_domain_reset_base import OgvDomainResetBase
from model import cg as G
from model import consts as C


@pyuvm.test()
class TestRstAloneCgCtrl(OgvDomainResetBase):
    async def body(self):
        label = "CG_CTRL written, then rst_ni alone"
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        await self.core_reset_alone(label)
        await self.cycles(300)
        for k in range(2):
            await self.expect_reg(f"{label}, read {k + 1}", G.REG_CG_CTRL, 0)
        for v in (G.CG_DIS, 0):
            await self.reg_write(G.REG_CG_CTRL, v)
            await self.expect_reg(f"{label}, written again", G.REG_CG_CTRL, v)
        await self.expect_reg(f"{label}, then", C.REG_ID, C.OGV_ID)
        await self.load_operands()
        await self.fma_add()
