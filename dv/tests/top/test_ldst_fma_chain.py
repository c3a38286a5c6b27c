"""Load-FMA-store sequences: strips of y = a * x + y (FP32 and FP64, LMUL 8 and
2) issued back to back so that loads, the FMA and the store overlap, with
register groups reused across strips (RAW, WAR and WAW hazards)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestLdstFmaChain(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("chain")
        g = self.g
        frames = []
        base_x, base_y = 0x4000, 0x14000
        for fmt, lmul, strips in ((C.FP32, 8, 6), (C.FP64, 2, 6), (C.FP32, 1, 8)):
            sew = C.FMT_WIDTH[fmt]
            vl = lmul * g.vlen // sew
            n = vl * strips
            self.set_memory(base_x, pack([rand_fp(fmt, rng, p_special=0.02, p_sub=0.05)
                                          for _ in range(n)], sew))
            self.set_memory(base_y, pack([rand_fp(fmt, rng, p_special=0.02, p_sub=0.05)
                                          for _ in range(n)], sew))
            a = rand_fp(fmt, rng, p_special=0, p_sub=0)
            frames.append(E.setvl(vl, sew, lmul))
            for s in range(strips):
                gx, gy = (0, 8) if s % 2 == 0 else (16, 24)
                off = s * vl * sew // 8
                frames.append(E.load(gx, base_x + off, sew=sew))
                frames.append(E.load(gy, base_y + off, sew=sew))
                frames.append(E.fma(C.MACC, gy, 0, gx, fmt=fmt, scalar=a))
                frames.append(E.store(gy, base_y + off, sew=sew))
            base_x += 0x2000
            base_y += 0x2000
        await self.send(frames)
