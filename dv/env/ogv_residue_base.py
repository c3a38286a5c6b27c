"""Base of the top-level residue fault tests (SAF_INJECT TARGET 0): the
injection request, the check of one residue report in the safety registers
and outputs, the check of a run without reports and the clear of the
residue source. A test keeps ``self.reports`` (cycles of residue reports at
the safety manager) and ``reset_marks()``, with a monitor of its own or the
one here (``start_report_monitor``)."""

import cocotb
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import sig_val
from model import consts as C


class OgvResidueTest(OgvBaseTest):
    def reset_marks(self):
        """Forget the report cycles (a test with more marks overrides it)."""
        self.reports = []

    def start_report_monitor(self):
        """Keep in ``self.reports`` the cycles in which the safety manager sees
        a residue report (``u_safety.res_any``: any residue port); False (and a
        failure) when that signal is not visible."""
        self.reset_marks()
        try:
            sig = self.dut.u_safety.res_any
        except AttributeError as exc:
            self.fail(f"cannot run: u_safety.res_any of ogv_top is not visible ({exc})")
            return False
        cocotb.start_soon(self._report_monitor(sig))
        return True

    async def _report_monitor(self, sig):
        while True:
            await RisingEdge(self.dut.clk)
            if sig_val(sig) == 1:
                self.reports.append(self.probe.cycle)

    async def inject(self, pipe, lane, block, sub):
        await self.reg_write(C.REG_SAF_INJECT,
                             (sub << C.SAF_SUB_LSB) | (block << C.SAF_BLOCK_LSB)
                             | (lane << C.SAF_LANE_LSB) | (pipe << C.SAF_PIPE_LSB)
                             | (C.INJ_RESIDUE << 1) | C.INJ_ARM)

    async def check_safety(self, label, pipe, lane, block, sub):
        """Exactly one residue report with these fields; None fields are not checked."""
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << C.FS_RESIDUE, f"{label}: SAF_SYND 0x{synd:x}, expected 0x1")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 2 and sig_val(self.dut.fault_level_o) == 2,
                   f"{label}: SAF_LEVEL {lvl} / fault_level_o {sig_val(self.dut.fault_level_o)}, "
                   f"expected 2")
        first = await self.reg_read(C.REG_SAF_FIRST)
        got = {"valid": first >> 31, "src": first & 7, "pipe": (first >> C.SAF_PIPE_LSB) & 3,
               "lane": (first >> C.SAF_LANE_LSB) & 7, "block": (first >> C.SAF_BLOCK_LSB) & 15,
               "sub": (first >> C.SAF_SUB_LSB) & 1}
        exp = {"valid": 1, "src": C.FS_RESIDUE, "pipe": pipe, "lane": lane, "block": block,
               "sub": sub}
        bad = {k: (got[k], v) for k, v in exp.items() if v is not None and got[k] != v}
        self.check(not bad, f"{label}: SAF_FIRST 0x{first:08x}: (got, expected) {bad}")
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_RESIDUE)
        self.check(n == 1, f"{label}: SAF_CNT(0) {n}, expected 1")
        for b in range(C.NRBLK):
            nb = await self.reg_read(C.REG_SAF_RCNT0 + 4 * b)
            want = 1 if b == block else 0
            self.check(nb == want, f"{label}: SAF_RCNT({b}) {nb}, expected {want}")
        irq = await self.reg_read(C.REG_IRQ_STATUS)
        self.check(irq & C.IRQ_FAULT, f"{label}: IRQ_STATUS 0x{irq:x} lacks FAULT")
        self.check(sig_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")
        self.check(len(self.reports) == 1,
                   f"{label}: {len(self.reports)} reporting cycles at the safety manager "
                   f"({self.reports[:4]}), expected 1")

    async def check_quiet(self, label):
        synd = await self.reg_read(C.REG_SAF_SYND)
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_RESIDUE)
        self.check(synd == 0 and n == 0 and not self.reports,
                   f"{label}: residue reports without injection (SAF_SYND 0x{synd:x}, "
                   f"SAF_CNT(0) {n}, report cycles {self.reports[:4]})")

    async def clear(self, block):
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_RESIDUE)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_RESIDUE, 0)
        await self.reg_write(C.REG_SAF_RCNT0 + 4 * block, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        first = await self.reg_read(C.REG_SAF_FIRST)
        nb = await self.reg_read(C.REG_SAF_RCNT0 + 4 * block)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0 and nb == 0
                   and not first & C.SAF_FIRST_VALID and sig_val(self.dut.irq_fault_o) == 0,
                   f"after clearing: level {lvl}, SAF_FIRST 0x{first:x}, SAF_RCNT({block}) "
                   f"{nb}, irq_fault_o {sig_val(self.dut.irq_fault_o)}")
        self.reset_marks()
