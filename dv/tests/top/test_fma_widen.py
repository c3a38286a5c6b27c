"""Widening FP16/BF16 -> FP32 FMA-class operations (ADD, SUB, RSUB, MUL, MACC,
NMACC, MSAC, NMSAC), LMUL 1, 2 and 4, every rounding mode: exact conversion of
the 16-bit operands and one FP32 rounding."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import OgvFmaSweep
from model import consts as C


@pyuvm.test()
class TestFmaWiden(OgvBaseTest):
    async def body(self):
        s = OgvFmaSweep(self, "widen")
        for fmt in (C.FP16, C.BF16):
            s.sweep(fmt, functs=range(8), rms=(0, 1, 2, 3, 4), forms=("vv", "vs"),
                    widen=True)
            s.sweep(fmt, functs=(C.MACC, C.SUB), rms=(C.RNE,), lmul=2, widen=True,
                    vl_mode="random")
            s.sweep(fmt, functs=(C.MUL,), rms=(C.RTZ,), lmul=4, widen=True)
        await self.send(s.frames)
