"""Trap rollback of the divide unit's destinations (the programming model's
trap rules, history-buffer restore): a division that traps on an enabled DZ
leaves its destination with the values held before it; a younger
independent FMA that issues behind a long trapping division (FP64, LMUL 8,
the trapping element last) and writes its destination before the trap is
taken leaves no trace either."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

ONE32, ONE64 = 0x3F800000, 0x3FF0000000000000


@pyuvm.test()
class TestDivRollback(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def body(self):
        rng = self.cfg.rng("rollback")
        g = self.g
        vl32 = g.vlen // 32
        vl64 = 8 * g.vlen // 64
        a = [ONE32] * vl32
        a[rng.randrange(vl32)] = 0
        self.set_memory(0x4000, pack(a, 32))
        self.set_memory(0x4100, pack(rand_elems(C.FP32, vl32, rng, p_special=0.0), 32))
        d64 = [ONE64] * vl64
        d64[-1] = 0  # the last element of the group divides by zero
        self.set_memory(0x5000, pack(d64, 64))
        frames = [
            # a trapping division into a destination with other old values
            E.setvl(vl32, 32, 1), E.load(8, 0x4000), E.load(9, 0x4100), E.load(10, 0x4200),
            E.settrap(C.DZ), E.div(C.DIV, 10, 8, 9, htag=0x10), E.clrtrap(), E.settrap(0),
            E.store(10, 0x20000),
            # a long trapping division, a younger independent FMA writes before the trap
            E.setvl(vl64, 64, 8), E.load(16, 0x5000, sew=64), E.load(24, 0x6000, sew=64),
            E.settrap(C.DZ), E.div(C.DIV, 0, 16, 24, fmt=C.FP64, htag=0x11),
            E.setvl(vl32, 32, 1), E.fma(C.ADD, 11, 9, 9, htag=0x12),
            E.clrtrap(), E.settrap(0),
            E.setvl(vl32, 32, 1), E.store(11, 0x20100),
            E.setvl(vl64, 64, 8), E.store(0, 0x21000, sew=64),
        ]
        await self.send(frames)
