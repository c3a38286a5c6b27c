"""FP32 FMA-class operations (paired 32-bit elements per lane): all 12
functions, every rounding mode (static and dynamic), vector-vector and
vector-scalar, special values and subnormals in either half of a lane word."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import OgvFmaSweep
from model import consts as C


@pyuvm.test()
class TestFmaFp32(OgvBaseTest):
    async def body(self):
        s = OgvFmaSweep(self, "fp32")
        await self.send(s.sweep(C.FP32, p_special=0.25, p_sub=0.2))
