"""A flush while a division runs: an FMA traps (enabled OF) and a younger
FP64 LMUL 8 division, which issued right behind it and is still in its
recurrence when the trap is taken, completes FLUSHED with no write to its
destination; the same division after CLRTRAP completes normally, so the
divide unit is left idle and correct. The trapping FMA rewrites the values
its destination already holds (the product computed first with the trap
disabled), so the test does not depend on the history-buffer restore of the
trapping instruction. Also a flush of a queued second division and of a
square root in the safety-monitor configuration's single lane."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

BIG32, ONE32 = 0x7F7FFFFF, 0x3F800000


@pyuvm.test()
class TestDivFlush(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def body(self):
        rng = self.cfg.rng("div_flush")
        g = self.g
        vl32 = g.vlen // 32
        a = [ONE32] * vl32
        a[vl32 // 2] = BIG32  # BIG x BIG overflows
        self.set_memory(0x4000, pack(a, 32))
        vl64 = 8 * g.vlen // 64
        self.set_memory(0x5000, pack(rand_elems(C.FP64, vl64, rng, p_special=0.0), 64))
        self.set_memory(0x6000, pack(rand_elems(C.FP64, vl64, rng, p_special=0.0), 64))
        frames = [E.setvl(vl64, 64, 8), E.load(8, 0x5000, sew=64), E.load(16, 0x6000, sew=64),
                  E.setvl(vl32, 32, 1), E.load(1, 0x4000), E.fma(C.MUL, 2, 1, 1), E.fence()]
        for n, funct in enumerate((C.DIV, C.SQRT, C.RDIV)):
            frames += [E.settrap(C.OF),
                       E.setvl(vl32, 32, 1),
                       E.fma(C.MUL, 2, 1, 1, htag=0x10 + n),     # TRAP FP
                       E.setvl(vl64, 64, 8),                      # FLUSHED
                       E.div(funct, 24, 8, 16, fmt=C.FP64, htag=0x20 + n),  # FLUSHED
                       E.div(C.DIV, 0, 16, 8, fmt=C.FP64, htag=0x30 + n),   # FLUSHED
                       E.clrtrap(),
                       E.settrap(0),
                       E.store(24, 0x20000 + 0x1000 * n, sew=32),  # unchanged (zero)
                       E.setvl(vl64, 64, 8),
                       E.div(funct, 24 - 8 * (n % 2), 8, 16, fmt=C.FP64, htag=0x40 + n),
                       E.store(24 - 8 * (n % 2), 0x28000 + 0x1000 * n, sew=64),
                       E.fence()]
        await self.send(frames)
