"""MISC short operations, every format: MIN, MAX, SGNJ, SGNJN, SGNJX, FEQ,
FLT, FLE, CLASS, MVVF, MVVV and MVFS in FP64, FP32, FP16 and BF16,
vector-vector and vector-scalar forms, on operand pairs drawn from a pool of
special values (quiet and signaling NaNs with payloads and both signs, +0
and -0, infinities, subnormals, equal numbers), LMUL 1 at VLMAX, then LMUL 2,
4 and 8 with random VL (tails, partial beats, VL 0); MVFS also at VL 0 and
with every SEW. Results (NaN payloads and signs kept by sign injection and
moves, canonical NaN of MIN and MAX, all-ones compare masks, class masks),
flags and MVFS response results are checked against the reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_misc_sweep import OgvMiscSweep
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestMiscOps(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvMiscSweep(self, "misc_ops")
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            s.short_sweep(fmt)
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            for lmul in (2, 4, 8):
                s.short_sweep(fmt, functs=(C.MIN, C.SGNJX, C.FLE, C.CLASS, C.MVVF, C.MVVV),
                              forms=("vv",), lmul=lmul, vl_mode="random")
        for fmt in (C.FP64, C.FP32, C.FP16):
            for vl in (0, 1, 3):
                s.short(C.MVFS, fmt, lmul=1, vl=vl)
        s.frames.append(E.setvl(0, 32, 1))
        s.frames.append(E.misc(C.MVFS, 0, 0, 16, fmt=C.FP32))
        await self.send(s.frames)
