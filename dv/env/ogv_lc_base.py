"""Base of the top-level lane-compare tests (LC_CTRL, LC_STATUS, LC_RESULT,
SAF_INJECT TARGET 3): a monitor of the lane-compare reports, the diagnosed
completions (``pipe_lc_end``), the FMA launches while watched and the fault
outputs; register helpers; the checks of a quiet run, of an injected
mismatch (safety registers) and of the fault latency counted from the
stimulus (the compare cycle C8 of the first pass of beat 0)."""

import cocotb
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import sig_val
from model import consts as C

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
CMP_STAGE = 8  # FMA pipe stage map: launch in C0, writeback and compare in C8


class OgvLaneCompareTest(OgvBaseTest):
    # ------------------------------------------------------------ monitors
    def start_monitor(self):
        """Checks that the watched ogv_top signals are visible and starts the
        monitor; False (and a failure) when they are not."""
        self.reset_marks()
        self.ends = 0
        self.end_pipes = set()
        try:
            self.dut.lc_fault.valid  # noqa: B018 (visibility)
            self.dut.pipe_lc_end  # noqa: B018
            for i in range(3 * self.g.nfma):
                self.dut.fma_rd[i].req  # noqa: B018
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: lc_fault, pipe_lc_end or the FMA read ports fma_rd of "
                      f"ogv_top are not visible ({exc})")
            return False
        cocotb.start_soon(self.monitor())
        return True

    async def monitor(self):
        """Cycles of lane-compare reports, diagnosed completions, FMA launches
        (a VRF read driven by an FMA pipe, while watched) and the fault
        outputs after the first watched launch."""
        d = self.dut
        rep = d.lc_fault.valid
        end = d.pipe_lc_end
        reads = [d.fma_rd[i].req for i in range(3 * self.g.nfma)]
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            if sig_val(rep) == 1:
                self.reports.append(c)
            e = sig_val(end)
            if e > 0:
                self.ends += 1
                self.end_pipes |= {p for p in range(self.g.nfma) if e >> p & 1}
            if self.launch_watch and any(sig_val(r) == 1 for r in reads):
                self.launches.append(c)
            if self.launches and self.t_lvl is None and sig_val(d.fault_level_o) >= 2:
                self.t_lvl = c
            if self.launches and self.t_irq is None and sig_val(d.irq_fault_o) == 1:
                self.t_irq = c

    def reset_marks(self):
        self.reports, self.launches = [], []
        self.launch_watch = False
        self.t_lvl = self.t_irq = None

    # ------------------------------------------------------------ registers
    async def lc_arm(self, label):
        await self.reg_write(C.REG_LC_CTRL, C.LC_ARM)
        st = await self.reg_read(C.REG_LC_STATUS)
        self.check(st == C.LC_BUSY, f"{label}: LC_STATUS 0x{st:x} after arming, expected BUSY")
        res = await self.reg_read(C.REG_LC_RESULT)
        self.check(res == 0, f"{label}: LC_RESULT 0x{res:08x} after arming, expected 0")

    async def lc_status(self, label, want):
        st = await self.reg_read(C.REG_LC_STATUS)
        self.check(st == want, f"{label}: LC_STATUS 0x{st:x}, expected 0x{want:x}")

    async def inject(self, pipe, lane, sub, target=C.INJ_LANE_DATA, block=0):
        await self.reg_write(C.REG_SAF_INJECT,
                             (sub << C.SAF_SUB_LSB) | (block << C.SAF_BLOCK_LSB)
                             | (lane << C.SAF_LANE_LSB) | (pipe << C.SAF_PIPE_LSB)
                             | (target << 1) | C.INJ_ARM)

    async def disarm(self):
        """A new request to a pipe replaces its armed flip (block 6: no FMA checker)."""
        for p in range(self.g.nfma):
            await self.inject(p, 0, 0, target=C.INJ_RESIDUE, block=C.BLK_DIV)

    # ------------------------------------------------------------ checks
    async def check_quiet(self, label):
        synd = await self.reg_read(C.REG_SAF_SYND)
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_LANE_CMP)
        self.check(synd == 0 and n == 0 and not self.reports,
                   f"{label}: fault reports without injection (SAF_SYND 0x{synd:x}, "
                   f"SAF_CNT(5) {n}, lane-compare report cycles {self.reports[:4]})")

    async def check_mismatch(self, label, lane):
        """Safety registers and outputs after one injected mismatch of the
        pair of lane ``lane``; returns SAF_FIRST.PIPE."""
        g = self.g
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << C.FS_LANE_CMP, f"{label}: SAF_SYND 0x{synd:x}, expected 0x20")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 2 and sig_val(self.dut.fault_level_o) == 2,
                   f"{label}: SAF_LEVEL {lvl} / fault_level_o {sig_val(self.dut.fault_level_o)}")
        first = await self.reg_read(C.REG_SAF_FIRST)
        got = {"valid": first >> 31, "src": first & 7, "lane": (first >> C.SAF_LANE_LSB) & 7,
               "block": (first >> C.SAF_BLOCK_LSB) & 15, "sub": (first >> C.SAF_SUB_LSB) & 1}
        exp = {"valid": 1, "src": C.FS_LANE_CMP, "lane": lane & ~1, "block": 0, "sub": 0}
        bad = {k: (got[k], v) for k, v in exp.items() if got[k] != v}
        self.check(not bad, f"{label}: SAF_FIRST 0x{first:08x}: (got, expected) {bad}")
        pipe = (first >> C.SAF_PIPE_LSB) & 3
        self.check(pipe < g.nfma, f"{label}: SAF_FIRST.PIPE {pipe} past the pipes")
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_LANE_CMP)
        self.check(n == 1, f"{label}: SAF_CNT(5) {n}, expected 1")
        irq = await self.reg_read(C.REG_IRQ_STATUS)
        self.check(irq & C.IRQ_FAULT, f"{label}: IRQ_STATUS 0x{irq:x} lacks FAULT")
        self.check(sig_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")
        self.check(len(self.reports) == 1,
                   f"{label}: {len(self.reports)} lane-compare report cycles "
                   f"({self.reports[:4]}), expected 1")
        return pipe

    def check_latency(self, label):
        if not self.launches or self.t_lvl is None or self.t_irq is None:
            self.fail(f"{label}: FMA launch / level / interrupt not seen "
                      f"({self.launches[:1]}, {self.t_lvl}, {self.t_irq})")
            return
        launch = self.launches[0]
        chk = launch + CMP_STAGE  # C8 of the first pass of beat 0
        lvl, irq = self.t_lvl - chk, self.t_irq - chk
        rep = "none" if not self.reports else f"{self.reports[0] - chk:+d}"
        self.logger.info(f"FAULT LATENCY {label}: first pass of beat 0 launched at cycle "
                         f"{launch}, compared (C8) in {chk}; lane-compare report {rep}, "
                         f"fault_level_o +{lvl}, irq_fault_o +{irq} cycles (limit {LIMIT})")
        self.perf_check(f"{label} compare to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} compare to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    async def clear(self):
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_LANE_CMP)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_LANE_CMP, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0,
                   f"after clearing: level {lvl}")
        self.reset_marks()
