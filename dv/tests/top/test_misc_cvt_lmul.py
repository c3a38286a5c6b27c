"""MISC CVT with LMUL and VL variants: widening (16 to 32, 16 to 64, 32 to 64
bits), narrowing (64 to 32, 64 to 16, 32 to 16) and equal-width conversions
at every legal LMUL (destination group of at most 8 registers), VL at random
from 0 to VLMAX, so partial last beats merge the old destination at the
destination width (tail-undisturbed) and the spread and gather of source and
destination beats is checked at every group size; random rounding modes."""

import pyuvm

from env import ogv_cvt_values as CV
from env.ogv_base_test import OgvBaseTest
from env.ogv_misc_sweep import OgvMiscSweep
from model import consts as C

PAIRS = [(C.T_FP16, C.T_FP32), (C.T_BF16, C.T_FP64), (C.T_FP32, C.T_FP64),
         (C.T_FP16, C.T_I64), (C.T_I32, C.T_FP64), (C.T_FP64, C.T_FP32),
         (C.T_FP64, C.T_FP16), (C.T_FP32, C.T_BF16), (C.T_I64, C.T_FP16),
         (C.T_FP64, C.T_I32), (C.T_FP16, C.T_FP16), (C.T_U32, C.T_FP32),
         (C.T_FP32, C.T_U32), (C.T_BF16, C.T_FP16)]


@pyuvm.test()
class TestMiscCvtLmul(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvMiscSweep(self, "cvt_lmul")
        for stype, dtype in PAIRS:
            sw, dw = C.TYPE_WIDTH[stype], C.TYPE_WIDTH[dtype]
            for lmul in (1, 2, 4, 8):
                if max(1, lmul * dw // sw) > 8:
                    continue
                vlmax = lmul * self.g.vlen // sw
                vl = s.rng.randint(0, vlmax)
                vals = [CV.random_source(stype, s.rng) for _ in range(vlmax)]
                s.cvt(stype, dtype, vals, (s.rng.randrange(5),), lmul=lmul, vl=vl)
        await self.send(s.frames)
