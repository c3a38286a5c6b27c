"""Write-response errors after a store committed: the store completes OK, and an
extra BUS_ERROR response (its host tag and sequence number, cause STORE_SLVERR
or STORE_DECERR) follows its own response; later commands are unaffected; the
bytes written by that store are excluded from the memory comparison."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestStoreBuserr(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("stberr")
        g = self.g
        bb = g.beat_bytes
        frames = []
        base = 0x10000
        for n in range(6):
            sew = rng.choice((32, 64))
            lmul = rng.choice((1, 2))
            vl = lmul * g.vlen // sew
            start = base + rng.randrange(bb)
            nbeats = (start % bb + vl * sew // 8 + bb - 1) // bb
            resp = C.RESP_SLVERR if n % 2 == 0 else C.RESP_DECERR
            self.set_write_error(start - start % bb + rng.randrange(nbeats) * bb, resp)
            frames += [E.setvl(vl, sew, lmul), E.load(0, 0x2000 + n * 0x200, sew=sew),
                       E.store(0, start, sew=sew, htag=0x70 + n, supp=n % 3 == 1),
                       E.store(0, base + 0x800, sew=sew), E.fma(C.ADD, 4, 0, 0, fmt=C.FP32
                                                                if sew == 32 else C.FP64),
                       E.fence()]
            base += 0x1000
        await self.send(frames)
