"""FP16 and BF16 FMA-class operations (non-widening): all 12 functions, every
rounding mode, vector-vector and vector-scalar. BF16 expected values come from
the exact path of the model, cross-checked against ml-dtypes for RNE."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import OgvFmaSweep
from model import consts as C


@pyuvm.test()
class TestFmaFp16Bf16(OgvBaseTest):
    async def body(self):
        s = OgvFmaSweep(self, "fp16")
        s.sweep(C.FP16, p_special=0.2, p_sub=0.2)
        s.sweep(C.BF16, p_special=0.2, p_sub=0.2)
        await self.send(s.frames)
