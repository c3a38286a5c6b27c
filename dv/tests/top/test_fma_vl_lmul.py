"""FMA with VL and LMUL variants: LMUL 1, 2, 4, 8 for FP32 and FP64, random VL
including 0 and partial beats, so tail elements (tail-undisturbed) and beats
past VL are checked through the stored destination groups."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import OgvFmaSweep
from model import consts as C


@pyuvm.test()
class TestFmaVlLmul(OgvBaseTest):
    async def body(self):
        s = OgvFmaSweep(self, "vl_lmul")
        for fmt in (C.FP32, C.FP64):
            for lmul in (1, 2, 4, 8):
                s.sweep(fmt, functs=(C.ADD, C.MACC, C.NMSUB), rms=(C.RNE, C.RDN),
                        forms=("vv", "vs"), lmul=lmul, vl_mode="random")
        await self.send(s.frames)
