"""Reset of the core domain alone after a register read, nothing
outstanding (integration guide, Clocks and resets; the core-only reset of
the programming model's AXI timeout recovery): after a reset of both
domains, one read of VERSION (0x00020000); 60 clk cycles later rst_ni alone
for 4 clk cycles (prst_ni high); a read of ID started right after the
release reads 0x4F475646, not the word of the read before the reset
(registers chapter, Register map), and no reply arrives that was not asked
for (the AXI4-Lite protocol checker, the design's crossing checkers). Then
VERSION, ID and CG_CTRL (reset value 0) read their values, and an FP32 load
and ADD run against the model."""

import pyuvm

from env.ogv_domain_reset_base import OgvDomainResetBase
from model import cg as G
from model import consts as C


@pyuvm.test()
class TestRstAloneId(OgvDomainResetBase):
    async def body(self):
        label = "VERSION read, then rst_ni alone"
        await self.expect_reg(f"{label}, before the reset", C.REG_VERSION, C.OGV_VERSION)
        await self.core_reset_alone(label)
        await self.expect_reg(f"{label}, right after the release", C.REG_ID, C.OGV_ID)
        await self.cycles(300)
        await self.expect_reg(f"{label}, then", C.REG_VERSION, C.OGV_VERSION)
        await self.expect_reg(f"{label}, then", C.REG_ID, C.OGV_ID)
        await self.expect_reg(f"{label}, then", G.REG_CG_CTRL, 0)
        await self.load_operands()
        await self.fma_add()
