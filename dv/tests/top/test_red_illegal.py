"""Reduction legality: VSCALAR (the frame with the one scalar beat of the
FMA class), WIDEN with REDMAX and REDMIN, WIDEN with FMT FP32 or at SEW 32,
WIDEN at LMUL 8, FMT not matching SEW, VS2 not aligned to LMUL, and a
reserved bit of 47:40 set each complete TRAP with cause ILLEGAL, the
command behind FLUSHED, and after CLRTRAP the next reduction executes. The
legal forms next to them execute: VD and VS1 unaligned at LMUL 8, VD inside
the source group, VD equal to VS1, widening at LMUL 4, VL = 0 at every
LMUL. Responses and the register file are compared with the model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import rand_fp
from model import consts as C
from model import encode as E
from model import reduce as R


@pyuvm.test()
class TestRedIllegal(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("redill")
        g = self.g
        vb = g.vreg_bytes
        self.set_memory(0x4000, bytes(b for _ in range(32 * vb // 4) for b in
                                      rand_fp(C.FP32, rng).to_bytes(4, "little")))
        frames = [E.setvl(8 * g.vlen // 64, 64, 8)] + [E.load(r, 0x4000 + r * vb, sew=64)
                                                       for r in (0, 8, 16, 24)]
        red = E.reduction
        ill = [
            (32, 1, [E.vector_word(C.CLS_FMA, R.REDUSUM, 3, 5, 8, 0, C.FP32, 1, 0),
                     rand_fp(C.FP32, rng)]),
            (32, 1, [E.vector_word(C.CLS_FMA, R.REDMIN, 3, 5, 8, 0, C.FP32, 1, 0), 0]),
            (16, 1, red(R.REDMAX, 3, 5, 8, fmt=C.FP16, widen=1)),
            (16, 2, red(R.REDMIN, 3, 5, 8, fmt=C.BF16, widen=1)),
            (32, 1, red(R.REDUSUM, 3, 5, 8, fmt=C.FP32, widen=1)),
            (32, 1, red(R.REDOSUM, 3, 5, 8, fmt=C.FP16, widen=1)),
            (16, 8, red(R.REDOSUM, 3, 5, 8, fmt=C.FP16, widen=1)),
            (32, 1, red(R.REDUSUM, 3, 5, 8, fmt=C.FP64)),
            (64, 1, red(R.REDMAX, 3, 5, 8, fmt=C.FP32)),
            (32, 4, red(R.REDUSUM, 3, 5, 10)),
            (16, 8, red(R.REDMAX, 3, 5, 12, fmt=C.BF16)),
            (32, 1, [red(R.REDUSUM, 3, 5, 8)[0] | (1 << 43)]),
        ]
        for n, (sew, lmul, f) in enumerate(ill):
            frames += [E.setvl(rng.randint(1, lmul * g.vlen // sew), sew, lmul), f,
                       red(R.REDUSUM, 4, 5, 8, fmt={16: C.FP16, 32: C.FP32, 64: C.FP64}[sew]),
                       E.clrtrap(), red(R.REDOSUM, 6 + n % 8, 5, 8,
                                        fmt={16: C.FP16, 32: C.FP32, 64: C.FP64}[sew])]
        legal = [
            (32, 8, red(R.REDUSUM, 3, 5, 8)),
            (64, 8, red(R.REDMAX, 9, 9, 8, fmt=C.FP64)),
            (32, 2, red(R.REDOSUM, 9, 17, 8)),
            (16, 4, red(R.REDOSUM, 7, 7, 8, fmt=C.BF16, widen=1)),
            (16, 4, red(R.REDUSUM, 10, 3, 8, fmt=C.FP16, widen=1)),
        ]
        for sew, lmul, f in legal:
            frames += [E.setvl(lmul * g.vlen // sew, sew, lmul), f]
        for lmul in (1, 2, 4, 8):
            for funct in R.FUNCTS:
                frames += [E.setvl(0, 32, lmul), red(funct, 20 + lmul, 5, 8, rm=4)]
        frames += [E.setvl(0, 16, 4), red(R.REDUSUM, 21, 5, 8, fmt=C.FP16, widen=1)]
        await self.send(frames)
