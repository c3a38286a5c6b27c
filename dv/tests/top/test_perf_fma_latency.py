"""Performance: dependent-FMA latency. A chain of dependent single-beat MACCs
(each reads the previous result as its accumulator; VL = one beat of elements)
for FP32, FP16, BF16 and FP64. In a dependent chain each instruction issues
when its predecessor's result can be forwarded, so in the steady state the
responses come one link apart: cycles per link = (last response - response of
link LINKS/4) / (links in between), which leaves out the fill of the command
queue and the pipeline. Targets of the specification (set at the main
configuration): <= 6 cycles for FP32, FP16 and BF16, <= 7 for FP64; the
safety-monitor configuration prints its figures."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

TARGETS = {C.FP32: 6.0, C.FP16: 6.0, C.BF16: 6.0, C.FP64: 7.0}
LINKS = 64


@pyuvm.test()
class TestPerfFmaLatency(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def chain(self, fmt):
        sew = C.FMT_WIDTH[fmt]
        vl = self.g.beat_bytes * 8 // sew
        await self.send([E.setvl(vl, sew, 1), E.load(8, 0x1000, sew=sew),
                         E.load(9, 0x2000, sew=sew), E.load(1, 0x3000, sew=sew)])
        await self.drain()
        self.probe.clear()
        await self.send([E.fma(C.MACC, 1, 8, 9, fmt=fmt) for _ in range(LINKS)])
        await self.drain()
        rsp = self.probe.rsp_cycles
        if not self.check(len(rsp) == LINKS, f"{len(rsp)} responses for {LINKS} links"):
            return None
        first = LINKS // 4
        gaps = [b - a for a, b in zip(rsp[first:], rsp[first + 1:])]
        per_link = (rsp[-1] - rsp[first]) / (LINKS - 1 - first)
        self.logger.info(f"{C.FMT_NAMES[fmt]} dependent chain: {per_link:.2f} cycles per "
                         f"link over links {first}..{LINKS - 1} (gaps {min(gaps)}..{max(gaps)})")
        return per_link

    async def body(self):
        for fmt in (C.FP32, C.FP16, C.BF16, C.FP64):
            per_link = await self.chain(fmt)
            if per_link is None:
                continue
            name = f"dependent_fma_cycles_{C.FMT_NAMES[fmt]}"
            if self.cfg.config_id == 0:
                self.perf_check(name, per_link, f"<= {TARGETS[fmt]}",
                                per_link <= TARGETS[fmt])
            else:
                self.perf.append((name, per_link, "none (safety-monitor)", True))
