"""Smoke test: configuration commands, suppressed responses, host tags and
sequence numbers, and a unit-stride load/store round trip."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestSmoke(OgvBaseTest):
    async def body(self):
        g = self.g
        rng = self.cfg.rng("smoke")
        data = bytes(rng.getrandbits(8) for _ in range(4 * g.vreg_bytes))
        self.set_memory(0x1000, data)
        frames = [
            E.setvl(5, 32, 1, htag=0x11),
            E.setvl(1 << 15, 64, 2, htag=0x12),
            E.setrm(C.RUP, htag=0x13),
            E.settrap(0, htag=0x14),
            E.getflags(htag=0x15),
            E.clrflags(htag=0x16),
            E.fence(htag=0x17),
            E.setvl(3, 16, 4, htag=0x18, supp=1),
            E.getflags(htag=0x19, irq=1),
        ]
        vlmax = 2 * g.vlen // 32
        frames += [E.setvl(vlmax, 32, 2, htag=0x20),
                   E.load(4, 0x1000, sew=32, htag=0x21),
                   E.store(4, 0x2000, sew=32, htag=0x22),
                   E.load(6, 0x1003, sew=32, htag=0x23),
                   E.store(6, 0x3005, sew=32, htag=0x24, supp=1),
                   E.fence(htag=0x25)]
        await self.send(frames)
        _ = pack  # helpers available to the other tests
