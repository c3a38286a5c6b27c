"""SLVERR and DECERR on load beats: the load traps with cause LOAD_SLVERR or
LOAD_DECERR and the lowest-indexed element with a byte in the failing beat
(the lower element wins when several beats fail); younger work is FLUSHED; the
destination keeps its old value; reads of the failing burst are drained."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestLoadBuserr(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("ldberr")
        g = self.g
        bb = g.beat_bytes
        frames = []
        base = 0x8000
        for n in range(8):
            sew = rng.choice((16, 32, 64))
            lmul = rng.choice((1, 2, 4))
            vl = lmul * g.vlen // sew
            nbytes = vl * sew // 8
            start = base + rng.randrange(bb)
            nbeats = (start % bb + nbytes + bb - 1) // bb
            fail = rng.randrange(nbeats)
            resp = C.RESP_SLVERR if n % 2 == 0 else C.RESP_DECERR
            self.set_read_error(start - start % bb + fail * bb, resp)
            if n % 3 == 2 and fail + 2 < nbeats:  # a second, higher failing beat
                other = C.RESP_DECERR if resp == C.RESP_SLVERR else C.RESP_SLVERR
                self.set_read_error(start - start % bb + (fail + 2) * bb, other)
            reg = 8 * (n % 3)
            frames += [E.setvl(vl, sew, lmul), E.load(reg, start, sew=sew, htag=0x40 + n),
                       E.fma(C.ADD, 24, 24, 24), E.store(reg, 0x30000 + n * 0x400, sew=sew),
                       E.clrtrap(), E.store(reg, 0x30000 + n * 0x400, sew=sew)]
            base += 0x1000
        await self.send(frames)
