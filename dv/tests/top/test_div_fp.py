"""DIV class, every format: DIV, RDIV and SQRT in FP64, FP32 (paired elements),
FP16 and BF16 (four per lane word), every static rounding mode and the
dynamic mode, vector-vector and vector-scalar forms (SQRT: vector only), on
operands with special values (zeros, infinities, quiet and signaling NaNs),
subnormals and values near the overflow and underflow thresholds; results,
flags and tails checked against the reference model through memory."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_sweep import OgvDivSweep
from model import consts as C


@pyuvm.test()
class TestDivFp(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def body(self):
        s = OgvDivSweep(self, "div_fp")
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            s.sweep(fmt, p_special=0.2, p_sub=0.2)
        await self.send(s.frames)
