"""Reductions at every VL from 0 to VLMAX at every LMUL: FP64, FP32 and
FP16 (functions in turn: REDUSUM, REDOSUM, REDMAX, REDMIN, so each function
meets every beat count and every partial beat) and the widening sums (FP16
and BF16 in turn, LMUL 1, 2, 4), rounding modes in turn. The source
elements at and above VL are random values that must not count; VL = 0
leaves the destination unchanged with no flags. Every result and the rest
of every destination are compared with the reference model
(dv/env/ogv_red_base.py)."""

import pyuvm

from env.ogv_red_base import OgvRedBase, RedCase
from env.ogv_stim import rand_fp
from model import consts as C
from model import reduce as R


@pyuvm.test()
class TestRedVlLmul(OgvRedBase):
    def cases(self, rng):
        out = []
        n = 0
        for fmt in (C.FP64, C.FP32, C.FP16):
            sew = C.FMT_WIDTH[fmt]
            for lmul in (1, 2, 4, 8):
                vmax = self.vlmax(sew, lmul)
                for vl in range(vmax + 1):
                    funct = R.FUNCTS[n % 4]
                    out.append(RedCase(funct, fmt, lmul, vl,
                                       [rand_fp(fmt, rng, p_special=0.02) for _ in range(vmax)],
                                       rand_fp(fmt, rng, p_special=0.02), rm=n % 5))
                    n += 1
        for lmul in (1, 2, 4):
            vmax = self.vlmax(16, lmul)
            for vl in range(vmax + 1):
                fmt = (C.FP16, C.BF16)[n % 2]
                funct = (R.REDUSUM, R.REDOSUM)[(n // 2) % 2]
                out.append(RedCase(funct, fmt, lmul, vl,
                                   [rand_fp(fmt, rng, p_special=0.02) for _ in range(vmax)],
                                   rand_fp(C.FP32, rng, p_special=0.02), rm=n % 5, widen=1))
                n += 1
        return out

    async def body(self):
        rng = self.cfg.rng("redvl")
        await self.run_cases(self.cases(rng), rng, "VL 0 .. VLMAX x LMUL")
