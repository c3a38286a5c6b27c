"""FP64 FMA-class operations through the whole unit: all 12 functions, every
static rounding mode and the dynamic mode, vector-vector and vector-scalar,
operands with special values and subnormals."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import OgvFmaSweep
from model import consts as C


@pyuvm.test()
class TestFmaFp64(OgvBaseTest):
    async def body(self):
        s = OgvFmaSweep(self, "fp64")
        await self.send(s.sweep(C.FP64))
