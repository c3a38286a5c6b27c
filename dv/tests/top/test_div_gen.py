"""Divide unit on the four-generation scoreboard: LMUL-8 FP32 (and LMUL-2
FP64) divides and square roots whose register groups are reused while the
divide runs, so its reads and writes meet every hazard the scoreboard tracks
for a variable-latency writer: a load into the divisor's group right behind
the divide (WAR on the divide's counted reads), a MACC chained on the
quotient (RAW, beat by beat), a load into the quotient's group behind that
MACC (WAW over two pending writers, a third generation of the beats), and a
second divide into the same group while the first one's writes are pending.
Values, flags and the register file are checked against the reference model
(responses and end-of-test register dump)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestDivGen(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("divgen")
        g = self.g
        frames = []
        base = 0x4000
        for fmt, lmul in ((C.FP32, 8), (C.FP64, 2)):
            sew = C.FMT_WIDTH[fmt]
            vl = lmul * g.vlen // sew
            nbytes = vl * sew // 8
            bases = [base + k * nbytes for k in range(4)]
            for b in bases:
                self.set_memory(b, pack([rand_fp(fmt, rng, p_special=0.02, p_sub=0.05)
                                         for _ in range(vl)], sew))
            base += 4 * nbytes
            a = rand_fp(fmt, rng, p_special=0, p_sub=0)
            frames.append(E.setvl(vl, sew, lmul))
            # vd = 8, divisor group 16, dividend group 24 (DIV: vs2 / vs1).
            frames.append(E.load(16, bases[0], sew=sew))
            frames.append(E.load(24, bases[1], sew=sew))
            frames.append(E.div(C.DIV, 8, 16, 24, fmt=fmt))
            frames.append(E.load(16, bases[2], sew=sew))               # WAR on the divisor
            frames.append(E.fma(C.MACC, 0, 0, 8, fmt=fmt, scalar=a))   # RAW on the quotient
            frames.append(E.load(8, bases[3], sew=sew))                # WAW behind DIV, MACC
            frames.append(E.div(C.SQRT, 24, 0, 8, fmt=fmt))            # reads the new load
            frames.append(E.div(C.RDIV, 24, 16, 24, fmt=fmt))          # WAW on a pending DIV
            frames.append(E.fma(C.MACC, 0, 0, 24, fmt=fmt, scalar=a))
        await self.send(frames)
