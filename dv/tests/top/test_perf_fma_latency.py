"""Performance: dependent-FMA latency. A chain of dependent single-beat MACCs
(each reads the previous result as its accumulator; VL = one beat of elements)
for FP32 and FP64. Cycles per link = the slope of completion time over chain
length (chains of 20 and 60 links), which removes the fixed pipeline and
response overhead. Targets of the specification: <= 6 (FP32), <= 7 (FP64)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

TARGETS = {C.FP32: 6.0, C.FP64: 7.0}


@pyuvm.test()
class TestPerfFmaLatency(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def chain(self, fmt, links):
        sew = C.FMT_WIDTH[fmt]
        vl = self.g.beat_bytes * 8 // sew
        await self.send([E.setvl(vl, sew, 1), E.load(8, 0x1000, sew=sew),
                         E.load(9, 0x2000, sew=sew), E.load(1, 0x3000, sew=sew)])
        await self.drain()
        self.probe.clear()
        await self.send([E.fma(C.MACC, 1, 8, 9, fmt=fmt) for _ in range(links)])
        await self.drain()
        p = self.probe
        return p.rsp_cycles[-1] - p.cmd_cycles[0]

    async def body(self):
        for fmt in (C.FP32, C.FP64):
            t20 = await self.chain(fmt, 20)
            t60 = await self.chain(fmt, 60)
            per_link = (t60 - t20) / 40
            name = f"dependent_fma_cycles_{C.FMT_NAMES[fmt]}"
            self.logger.info(f"{name}: 20 links {t20} cycles, 60 links {t60} cycles, "
                             f"{per_link:.2f} per link")
            self.perf_check(name, per_link, f"<= {TARGETS[fmt]}", per_link <= TARGETS[fmt])
