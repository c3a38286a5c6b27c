"""Reset of the register domain alone after an arming write, nothing
outstanding (integration guide, Clocks and resets): after a reset of both
domains and a load of the operands, one write LC_CTRL = 1 (ARM), then a
diagnosed FP32 ADD at VL = VLMAX completes against the model; 100 clk cycles
later prst_ni alone for 5 pclk cycles (rst_ni high); 100 clk cycles later
LC_STATUS reads DONE (2), not BUSY: the registers live in the clk domain and
keep their values, and the arming write is not performed again (registers
chapter, Timing and Lane-compare diagnostic). LC_PASSCNT reads 1 and
LC_RESULT VALID, PPB 2, PASSES 2 x the destination beats. A second ADD is
not diagnosed: LC_STATUS DONE and LC_PASSCNT 1 again."""

import pyuvm

from env.ogv_domain_reset_base import OgvDomainResetBase
from model import consts as C


@pyuvm.test()
class TestPrstAloneLc(OgvDomainResetBase):
    async def body(self):
        label = "LC_CTRL.ARM and a diagnosed ADD, then prst_ni alone"
        await self.load_operands()
        await self.reg_write(C.REG_LC_CTRL, C.LC_ARM)
        await self.fma_add(vd=3, htag=0x300)
        await self.reg_reset_alone(label)
        await self.expect_reg(label, C.REG_LC_STATUS, C.LC_DONE)
        await self.expect_reg(label, C.REG_LC_PASSCNT, 1)
        await self.expect_reg(label, C.REG_LC_RESULT, self.lc_result_clean())
        await self.fma_add(vd=4, htag=0x310)
        await self.expect_reg(f"{label}, a second ADD", C.REG_LC_STATUS, C.LC_DONE)
        await self.expect_reg(f"{label}, a second ADD", C.REG_LC_PASSCNT, 1)
        await self.expect_reg(f"{label}, then", C.REG_ID, C.OGV_ID)
