"""Base of the top-level tests of a reset of one clock domain alone with no
register access outstanding (integration guide, Clocks and resets: assert
``rst_ni`` and ``prst_ni`` together, or reset one domain only while no
register access is outstanding; programming model, AXI timeout: the
core-only reset is a recovery step).

The registers live in the ``clk`` domain (registers chapter, Timing): after
``rst_ni`` alone they read their reset values (registers chapter, Register
map), after ``prst_ni`` alone they keep their values; a read returns the
word of the register it addresses, and no access is performed again.
Expected values: the registers chapter through dv/model/consts.py and
dv/model/cg.py; the lane-compare result word as the registers chapter
(Lane-compare diagnostic) gives it. The command traffic around the resets is
checked by the scoreboard against the reference model, and the end-of-test
register dump against the model's state after the last reset.

Helpers: the timing of the resets (60 ``clk`` cycles of quiet before a
core-only reset of 4 ``clk`` cycles, 100 before a register-domain reset of 5
``pclk`` cycles), reads checked against a value, and a diagnosed FP32 ADD at
VL = VLMAX on operands loaded first (the registers before the FMA hold
random memory)."""

from env.ogv_base_test import OgvBaseTest
from model import cg as G
from model import consts as C
from model import encode as E

CORE_QUIET = 60  # clk cycles from the last completed access to a core-only reset
CORE_RESET_CLK = 4
REG_QUIET = 100  # clk cycles before (and after) a register-domain reset
REG_RESET_PCLK = 5
NAMES = {C.REG_ID: "ID", C.REG_VERSION: "VERSION", G.REG_CG_CTRL: "CG_CTRL",
         C.REG_LC_STATUS: "LC_STATUS", C.REG_LC_PASSCNT: "LC_PASSCNT",
         C.REG_LC_RESULT: "LC_RESULT", C.REG_IRQ_EN: "IRQ_EN"}
LC_PPB_FP32 = 2  # passes per beat of an FP32 instruction


class OgvDomainResetBase(OgvBaseTest):
    async def expect_reg(self, label, addr, want):
        got = await self.reg_read(addr)
        self.check(got == want, f"{label}: {NAMES.get(addr, hex(addr))} reads 0x{got:08x}, "
                   f"expected 0x{want:08x}")
        return got

    async def core_reset_alone(self, label):
        """60 clk cycles of quiet, then rst_ni alone for 4 clk cycles."""
        self.logger.info(f"{label}: rst_ni alone for {CORE_RESET_CLK} clk cycles")
        await self.cycles(CORE_QUIET)
        await self.reset_core_domain(CORE_RESET_CLK)
        self.probe.last_progress = self.probe.cycle

    async def reg_reset_alone(self, label):
        """100 clk cycles of quiet, prst_ni alone for 5 pclk cycles, 100 clk
        cycles of quiet."""
        self.logger.info(f"{label}: prst_ni alone for {REG_RESET_PCLK} pclk cycles")
        await self.cycles(REG_QUIET)
        await self.reset_reg_domain(REG_RESET_PCLK)
        await self.cycles(REG_QUIET)
        self.probe.last_progress = self.probe.cycle

    def lc_steps(self):
        """Destination beats of an FP32 instruction at VL = VLMAX, LMUL 1."""
        return self.g.vlen // (64 * self.g.nlanes)

    def lc_result_clean(self):
        """LC_RESULT of a clean FP32 diagnostic at VL = VLMAX, LMUL 1."""
        return (C.LCR_VALID | (LC_PPB_FP32 << C.LCR_PPB_LSB)
                | (LC_PPB_FP32 * self.lc_steps()))

    async def load_operands(self, base=0x2000):
        g = self.g
        await self.send([E.setvl(g.vlen // 32, 32, 1), E.load(1, base),
                         E.load(2, base + 0x100), E.fence()])
        await self.drain()

    async def fma_add(self, vd=3, htag=0x300):
        """One FP32 ADD at VL = VLMAX (after load_operands), drained."""
        await self.send([E.fma(C.ADD, vd, 1, 2, htag=htag), E.fence(htag=htag + 1)])
        await self.drain()
