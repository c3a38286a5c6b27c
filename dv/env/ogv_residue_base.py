"""Base of the top-level residue fault tests (SAF_INJECT TARGET 0): the
injection request, the check of one residue report in the safety registers
and outputs, the check of a run without reports and the clear of the
residue source. A test keeps ``self.reports`` (cycles of residue reports at
the safety manager) and ``reset_marks()``, with a monitor of its own or the
one here (``start_report_monitor``). ``OgvFmaResidueTest`` adds what the
FMA-pipe residue tests share: the monitor of reports, flushes, FMA launches
and the fault outputs, the fault-latency check from the checker's lane
stage, and the injection armed in every FMA pipe."""

import cocotb
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import sig_val
from model import consts as C

LIMIT = 8  # cycles, checker seeing the error to the fault outputs


def check_stage(block):
    """Lane stage (FMA lane chapter, residue checking) in which the block's
    checker compares (the same for every format and for FDOT4)."""
    if block == C.BLK_FORMAT:
        return 2
    if block == C.BLK_ALIGN:
        return 3
    if block in (C.BLK_ALIGN2, C.BLK_MUL):
        return 4
    if block in (C.BLK_NORM, C.BLK_ROUND):
        return 6  # S5 operands registered, compared in S6 (every format)
    return 5  # adder, LZA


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


class OgvFmaResidueTest(OgvResidueTest):
    """Residue tests of the FMA pipes: start ``monitor()``, set
    ``launch_watch`` before the instruction whose first beat is measured."""

    def reset_marks(self):
        self.reports, self.flushes, self.launches = [], [], []
        self.launch_watch = False
        self.t_lvl = self.t_irq = None

    def sample(self, cycle):
        """Called by the monitor at the end of every cycle (a test with more
        marks overrides it)."""

    async def monitor(self):
        """Cycles of residue reports, flushes, FMA launches (a VRF read
        driven by an FMA pipe) and the fault outputs after the first launch."""
        d = self.dut
        rep = d.u_safety.res_any
        flush = d.ctl.flush
        reads = [d.fma_rd[i].req for i in range(3 * self.g.nfma)]
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            if sig_val(rep) == 1:
                self.reports.append(c)
            if sig_val(flush) == 1:
                self.flushes.append(c)
            if self.launch_watch and any(sig_val(r) == 1 for r in reads):
                self.launches.append(c)
            if self.launches and self.t_lvl is None and sig_val(d.fault_level_o) >= 2:
                self.t_lvl = c
            if self.launches and self.t_irq is None and sig_val(d.irq_fault_o) == 1:
                self.t_irq = c
            self.sample(c)

    def check_latency(self, label, block, what="FMA"):
        """Checker stage of the first launched beat to fault_level_o and
        irq_fault_o, at most LIMIT cycles each."""
        if not self.launches or self.t_lvl is None or self.t_irq is None:
            self.fail(f"{label}: {what} launch / level / interrupt not seen "
                      f"({self.launches[:1]}, {self.t_lvl}, {self.t_irq})")
            return
        launch = self.launches[0]
        stage = check_stage(block)
        chk = launch + 1 + stage  # lane stage Sk is pipe cycle C(k+1)
        lvl, irq = self.t_lvl - chk, self.t_irq - chk
        self.logger.info(f"FAULT LATENCY {label}: first beat launched at cycle {launch}, at "
                         f"the checker's stage S{stage} in {chk}; "
                         f"fault_level_o +{lvl}, irq_fault_o +{irq} cycles (limit {LIMIT})")
        self.perf_check(f"{label} checker to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} checker to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    async def arm(self, lane, block, sub):
        """Arms the flip in every FMA pipe: which pipe an instruction takes is
        issue's choice (estimated start, bank phase), not the test's."""
        for p in range(self.g.nfma):
            await self.inject(p, lane, block, sub)

    async def disarm(self, lane):
        """A new request replaces one not applied yet; block 6 (divide) arms no
        FMA checker."""
        for p in range(self.g.nfma):
            await self.inject(p, lane, C.BLK_DIV, 0)
