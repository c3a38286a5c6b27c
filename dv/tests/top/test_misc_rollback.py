"""Trap rollback of the misc pipe's destinations (the programming model's
trap rules, history-buffer restore): a convert that traps on an enabled OF
(FP64 to FP16 overflow) leaves its destination with the values held before
it; a younger MISC move behind a trapping division leaves no trace."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

ONE32, ONE64, BIG64 = 0x3F800000, 0x3FF0000000000000, 0x7FEFFFFFFFFFFFFF


@pyuvm.test()
class TestMiscRollback(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV", "MISC"}

    async def body(self):
        rng = self.cfg.rng("rollback")
        g = self.g
        vl32 = g.vlen // 32
        a = [ONE32] * vl32
        a[rng.randrange(vl32)] = 0
        self.set_memory(0x4000, pack(a, 32))
        self.set_memory(0x4100, pack(rand_elems(C.FP32, vl32, rng, p_special=0.0), 32))
        frames = [E.setvl(vl32, 32, 1), E.load(8, 0x4000), E.load(9, 0x4100)]
        c64 = [ONE64] * (g.vlen // 64)
        c64[0] = BIG64
        self.set_memory(0x7000, pack(c64, 64))
        frames += [
            # a trapping narrowing convert (FP64 to FP16 overflow)
            E.setvl(g.vlen // 64, 64, 1), E.load(12, 0x7000, sew=64),
            E.load(13, 0x7100, sew=64),
            E.settrap(C.OF), E.misc(C.CVT, 13, 0, 12, stype=C.T_FP64, dtype=C.T_FP16,
                                    htag=0x13),
            E.clrtrap(), E.settrap(0), E.store(13, 0x22000, sew=64),
            # a younger move behind a trapping division
            E.setvl(vl32, 32, 1), E.settrap(C.DZ | C.NV),
            E.div(C.DIV, 14, 8, 9, htag=0x14), E.misc(C.MVVV, 15, 0, 9, htag=0x15),
            E.clrtrap(), E.settrap(0), E.store(14, 0x23000), E.store(15, 0x23100),
        ]
        await self.send(frames)
