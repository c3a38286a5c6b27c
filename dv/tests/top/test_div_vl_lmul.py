"""DIV class with VL and LMUL variants: LMUL 1, 2, 4, 8 in every format, VL
at random from 0 to VLMAX and partial last beats, so tail elements
(tail-undisturbed) and beats past VL are checked through the stored
destination groups; DIV, RDIV (vector-scalar) and SQRT, two rounding modes."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_sweep import OgvDivSweep
from model import consts as C


@pyuvm.test()
class TestDivVlLmul(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def body(self):
        s = OgvDivSweep(self, "div_vl_lmul")
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            for lmul in (1, 2, 4, 8):
                s.sweep(fmt, functs=(C.DIV, C.SQRT), rms=(C.RDN,), forms=("vv",),
                        lmul=lmul, vl_mode="random")
                s.sweep(fmt, functs=(C.RDIV,), rms=(C.RMM,), forms=("vs",), lmul=lmul,
                        vl_mode="partial")
        await self.send(s.frames)
