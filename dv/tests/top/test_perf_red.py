"""Performance: reduction latency, command to response (the s_cmd handshake
of the reduction's command word to the m_rsp handshake of its response),
each reduction sent alone to an idle unit with its sources already in the
register file, no back-pressure. Targets of the specification (main
configuration): a tree FP32 sum (REDUSUM) of one register (16 elements)
within 60 cycles, of an LMUL-8 group (128 elements) within 100 cycles; an
ordered FP32 sum (REDOSUM) of VL elements within 6 x VL + 20 cycles (VL 1,
2, 16, 64 and 128 at LMUL 8, and 16 at LMUL 1). Each figure is the worst
of three runs. The safety-monitor configuration prints its figures (no
target). The results are checked against the model as in every test."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E
from model import reduce as R

RUNS = 3


@pyuvm.test()
class TestPerfRed(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def latency(self, funct, lmul, vl):
        """Worst command-to-response cycles of RUNS reductions, or None."""
        g = self.g
        rng = self.cfg.rng(f"perf{funct}{lmul}{vl}")
        vmax = lmul * g.vlen // 32
        self.set_memory(0x4000, pack([rand_fp(C.FP32, rng, p_special=0) for _ in range(vmax)],
                                     32))
        await self.send([E.setvl(vmax, 32, lmul), E.load(8, 0x4000), E.load(16, 0x4000),
                         E.setvl(vl, 32, lmul)])
        await self.drain()
        worst = None
        for k in range(RUNS):
            self.probe.clear()
            await self.send([E.reduction(funct, 24 + k, 16, 8, fmt=C.FP32)])
            await self.drain()
            p = self.probe
            if not self.check(len(p.cmd_cycles) == 1 and len(p.rsp_cycles) == 1,
                              f"{R.NAMES[funct]} LMUL {lmul} VL {vl}: {len(p.cmd_cycles)} "
                              f"command beats, {len(p.rsp_cycles)} responses"):
                return None
            t = p.rsp_cycles[0] - p.cmd_cycles[0]
            worst = t if worst is None else max(worst, t)
        return worst

    async def body(self):
        g = self.g
        main = self.cfg.config_id == 0
        points = [(R.REDUSUM, 1, g.vlen // 32, 60), (R.REDUSUM, 8, 8 * g.vlen // 32, 100)]
        for lmul, vl in ((8, 1), (8, 2), (1, g.vlen // 32), (8, g.vlen // 32),
                         (8, 4 * g.vlen // 32), (8, 8 * g.vlen // 32)):
            points.append((R.REDOSUM, lmul, vl, 6 * vl + 20))
        for funct, lmul, vl, target in points:
            t = await self.latency(funct, lmul, vl)
            if t is None:
                continue
            name = (f"{'tree' if funct == R.REDUSUM else 'ordered'}_fp32_sum_lmul{lmul}_vl{vl}"
                    f"_cycles")
            if main:
                self.perf_check(name, t, f"<= {target}", t <= target)
            else:
                self.perf.append((name, t, "none (safety-monitor)", True))
