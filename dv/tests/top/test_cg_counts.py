"""Clock gating: gated-cycle counts of workloads that use one pipe type, and
the gating disable bit (clock gating chapter: Enable, Wake-up, Gating
disable, Gated-cycle counters; register chapter: CG_CTRL, PERF_GATED).

After reset CG_CTRL reads 0 (gating on). Operands are loaded first; then
for each workload class (FMA, MISC, DIV, LOAD, STORE) PERF_GATED(0..6) are
read, the workload runs in two bursts with an idle gap of 400 cycles
between them and 300 cycles after them, and the counters are read again.
Expected (dv/model/cg.py): a region the class does not wake counts every
cycle of the window (within the reading tolerance); a woken region counts
fewer: at least as many cycles as it must have run (FMA pipes together:
one per destination beat; divide, misc: one per instruction; the history
buffer: one per woken instruction) fewer than the window, and at least the
idle gaps less the hold time and the tolerance. PERF_GATED(1) reads 0 in
the safety-monitor configuration. Every response against the model.

Disable: CG_CTRL = 1 reads back 1; over a window with and without traffic
no counter moves (every clock runs); CG_CTRL = 0 again: the unused regions
count every cycle once more. ``test_en_i`` high for a window does not change
the counts (they follow the functional enables)."""

import pyuvm

from env.ogv_cg_base import TOL, OgvCgBase
from model import cg as G
from model import consts as C
from model import encode as E

GAP = 400
TAIL = 300


@pyuvm.test()
class TestCgCounts(OgvCgBase):
    def configure(self, cfg):
        cfg.quiet()

    def workload(self, cls, n, k0):
        vl = self.g.vlen // 32
        f = []
        for k in range(n):
            j = k0 + k
            if cls == "FMA":
                f.append(E.fma(C.MACC, 16 + j % 8, 8, 9))
            elif cls == "MISC":
                f.append(E.misc(C.MAX, 16 + j % 8, 8, 9))
            elif cls == "DIV":
                f.append(E.div(C.DIV, 16 + j % 8, 8, 9))
            elif cls == "LOAD":
                f.append(E.load(16 + j % 8, 0x1000 + 0x40 * (j % 32)))
            else:
                f.append(E.store(8 + j % 2, 0x20000 + vl * 4 * (j % 64)))
        return f

    async def run_class(self, cls):
        n = 12 if cls == "DIV" else 40
        await self.cycles(50)
        before = await self.read_gated()
        await self.send(self.workload(cls, n // 2, 0))
        await self.drain()
        await self.cycles(GAP)
        await self.send(self.workload(cls, n - n // 2, n // 2))
        await self.drain()
        await self.cycles(TAIL)
        after = await self.read_gated()
        delta = self.gated_delta(before, after)
        used = G.used_by([cls])
        bpr = self.g.vlen // (64 * self.g.nlanes)
        min_on = {r: n for r in used}
        if cls == "FMA":
            # the two pipes share the beats; each used region ran at least
            # its share, the pair together one cycle per destination beat
            min_on = {G.HB: n}
            on = sum(delta[r][1] - delta[r][0] for r in (G.FMA0, G.FMA1)
                     if r in G.present(self.g))
            self.check(on >= n * bpr - TOL, f"FMA: pipes ran {on} cycles together, expected at "
                                            f"least one per destination beat ({n * bpr})")
        idle = GAP + TAIL - 2 * (G.CG_HOLD + TOL + 20)
        self.check_counts(cls, delta, used, min_on, {r: idle for r in used})
        self.logger.info(f"{cls}: gated/window per region " + ", ".join(
            f"{G.NAMES[r]} {g}/{w}" for r, (g, w) in enumerate(delta)))

    async def body(self):
        g = self.g
        cg = await self.reg_read(G.REG_CG_CTRL)
        self.check(cg == 0, f"CG_CTRL after reset reads 0x{cg:x}, expected 0 (gating on)")
        vl = g.vlen // 32
        await self.send([E.setvl(vl, 32, 1), E.load(8, 0x1000), E.load(9, 0x2000), E.fence()])
        await self.drain()
        for cls in ("FMA", "MISC", "DIV", "LOAD", "STORE"):
            await self.run_class(cls)
        # ---- absent pipe
        if g.nfma == 1:
            v = await self.reg_read(G.REG_PERF_GATED0 + 4 * G.FMA1)
            self.check(v == 0, f"PERF_GATED(1) reads {v} with one FMA pipe, expected 0")
        # ---- disable
        await self.reg_write(G.REG_CG_CTRL, G.CG_DIS)
        cg = await self.reg_read(G.REG_CG_CTRL)
        self.check(cg == G.CG_DIS, f"CG_CTRL reads 0x{cg:x} after writing 1")
        await self.cycles(20)
        before = await self.read_gated()
        await self.send(self.workload("FMA", 10, 0) + self.workload("LOAD", 4, 0))
        await self.drain()
        await self.cycles(300)
        after = await self.read_gated()
        for r, (got, win) in enumerate(self.gated_delta(before, after)):
            self.check(got == 0, f"CG_CTRL.DIS = 1: PERF_GATED({r}) ({G.NAMES[r]}) moved by "
                                 f"{got} over {win} cycles, expected 0")
        await self.reg_write(G.REG_CG_CTRL, 0)
        await self.cycles(20)
        await self.all_gated_check("gating on again")
        # ---- test enable: the counts follow the functional enables
        self.dut.test_en_i.value = 1
        await self.cycles(4)
        await self.all_gated_check("test_en_i high")
        self.dut.test_en_i.value = 0
        await self.cycles(4)
