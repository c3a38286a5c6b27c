"""Base of the top-level tests of the safety manager's ECC_UE count for a
damaged VRF lane word (programming model, Instruction semantics, exceptions
and traps: every machine check is reported exactly once; registers chapter,
SAF_INJECT, SAF_SYND and SAF_CNT): the trap base plus the steps these tests
share: putting a double-bit error into one lane word of beat 0 of a
register through SAF_INJECT and a clean load (the model told of it),
looking up the model's expected response of a host tag, reading and
clearing SAF_SYND and SAF_CNT, and checking that nothing was reported
since the last clear or that exactly one ECC_UE report and nothing else
was made."""

from model import consts as C
from model import encode as E

from .ogv_trap_base import OgvTrapBase


class OgvUeReportBase(OgvTrapBase):
    def expected(self, htag):
        """The model's expected response with host tag htag among those not
        yet matched, or None."""
        for rsp, _ in self.sb.expected:
            if rsp.htag == htag:
                return rsp
        return None

    @staticmethod
    def is_ue(rsp):
        return rsp is not None and rsp.status == C.ST_MCHECK and rsp.cause == C.C_ECC_UE

    async def report_counts(self):
        """SAF_CNT(0..5) as read."""
        return [await self.reg_read(C.REG_SAF_CNT0 + 4 * s) for s in range(6)]

    async def clear_saf(self, counts=None):
        """Clear SAF_SYND, the fault interrupt status and SAF_CNT(2), and every
        other source's counter unless counts (as read) shows it at 0."""
        await self.reg_write(C.REG_SAF_SYND, 0x3F)
        for s in range(6):
            if s == C.FS_ECC_UE or counts is None or counts[s]:
                await self.reg_write(C.REG_SAF_CNT0 + 4 * s, 0)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)

    async def check_no_report(self, label):
        """SAF_SYND and SAF_CNT(2) read 0: nothing reported since the last
        clear. Clears whatever was reported."""
        synd = await self.reg_read(C.REG_SAF_SYND)
        ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        if not self.check(synd == 0 and ue == 0,
                          f"{label}: SAF_SYND 0x{synd:x}, SAF_CNT(2) {ue}; expected no "
                          f"report since the last clear"):
            await self.clear_saf()

    async def check_one_report(self, what):
        """SAF_CNT(2) = 1, every other SAF_CNT 0 and SAF_SYND = ECC_UE alone.
        Returns (all held, SAF_CNT(0..5), SAF_SYND)."""
        cnt = await self.report_counts()
        synd = await self.reg_read(C.REG_SAF_SYND)
        others = [c for s, c in enumerate(cnt) if s != C.FS_ECC_UE]
        ok = self.check(cnt[C.FS_ECC_UE] == 1, f"{what}: SAF_CNT(2) {cnt[C.FS_ECC_UE]}, "
                                               f"expected 1")
        ok &= self.check(others == [0] * 5, f"{what}: SAF_CNT(0..5) {cnt}, expected no source "
                                            f"but ECC_UE")
        ok &= self.check(synd == 1 << C.FS_ECC_UE, f"{what}: SAF_SYND 0x{synd:x}, expected "
                                                   f"0x{1 << C.FS_ECC_UE:x}")
        return ok, cnt, synd

    async def damage(self, reg, lane, area):
        """Arm SAF_INJECT (TARGET 2, double bit) for lane and load reg clean
        from area at SEW 32, VL = VLMAX: lane word `lane` of beat 0 of reg
        holds the uncorrectable error; the model is told of it."""
        vmax32 = self.g.vlen // 32
        await self.reg_write(C.REG_SAF_INJECT,
                             (lane << C.SAF_LANE_LSB) | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
        await self.send([E.setvl(vmax32, 32, 1), E.load(reg, area), E.fence()])
        await self.drain()
        self.sb.model.inject_ecc_ue(reg, 0, lane)
