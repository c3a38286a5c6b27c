"""SETVL edge cases: AVL 0, 1, VLMAX - 1, VLMAX, VLMAX + 1 and 65535 for every
SEW (16, 32, 64) and LMUL (1, 2, 4, 8); SUPP on SETVL; the granted VL is used
by the next memory access (checked through memory)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import encode as E


@pyuvm.test()
class TestSetvl(OgvBaseTest):
    async def body(self):
        g = self.g
        frames = []
        n = 0
        for sew in (16, 32, 64):
            for lmul in (1, 2, 4, 8):
                vlmax = lmul * g.vlen // sew
                for avl in (0, 1, vlmax - 1, vlmax, vlmax + 1, 65535):
                    frames.append(E.setvl(avl, sew, lmul, htag=n, supp=(n % 7 == 3)))
                    n += 1
                frames.append(E.setvl(vlmax - 1, sew, lmul))
                frames.append(E.load(0, 0x1000 + n * 8, sew=sew))
                frames.append(E.store(0, 0x20000 + n * 0x100, sew=sew))
        await self.send(frames)
