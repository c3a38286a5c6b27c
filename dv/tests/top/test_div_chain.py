"""DIV class in a stream of other work, under heavier response back-pressure:
an FMA result divided (RAW into the divide unit), the quotient consumed by an
FMA, a second division and a chained store (RAW out of it, beat by beat);
younger independent FMAs, loads and stores behind a long LMUL 8 division
(they issue and complete while it runs; responses stay in program order);
a load that overwrites a division's source right behind it (WAR) and an FMA
that overwrites its destination right behind it (WAW); back-to-back
dependent and independent divisions and square roots. Every register and
stored group is checked against the reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestDivChain(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.rsp_bp = 0.5
        cfg.cmd_gap = 0.1

    async def body(self):
        rng = self.cfg.rng("div_chain")
        g = self.g
        frames = []
        combos = [(fmt, lmul) for fmt in (C.FP32, C.FP64, C.FP16) for lmul in (1, 2, 8)]
        for idx, (fmt, lmul) in enumerate(combos):
            sew = C.FMT_WIDTH[fmt]
            vlmax = lmul * g.vlen // sew
            base = 0x4000 + 0x1800 * idx  # three source groups of up to 512 bytes
            for k in range(3):
                self.set_memory(base + k * 0x800,
                                pack(rand_elems(fmt, vlmax, rng, p_special=0.05), sew))
            out = 0x20000 + 0x1000 * idx  # three stored groups
            vl = vlmax if lmul != 2 else rng.randint(1, vlmax)
            frames += [E.setvl(vlmax, sew, lmul),
                       E.load(8, base, sew=sew), E.load(16, base + 0x800, sew=sew),
                       E.load(24, base + 0x1000, sew=sew),
                       E.setvl(vl, sew, lmul),
                       E.fma(C.MUL, 0, 8, 16, fmt=fmt),          # producer
                       E.div(C.DIV, 0, 24, 0, fmt=fmt),          # v0 = v0 / v24 in place
                       E.fma(C.ADD, 8, 0, 0, fmt=fmt),           # consumer of the quotient
                       E.div(C.SQRT, 24, 0, 8, fmt=fmt),         # sqrt of the FMA result
                       E.store(0, out, sew=sew),                 # chained store
                       E.div(C.RDIV, 16, 0, 24, fmt=fmt,
                             scalar=rand_elems(fmt, 1, rng)[0]),  # independent of v0
                       E.load(0, base + 0x800, sew=sew),         # WAR behind the store
                       E.fma(C.ADD, 16, 8, 8, fmt=fmt),          # WAW on the RDIV's dest
                       E.store(16, out + 0x400, sew=sew),
                       E.store(24, out + 0x800, sew=sew)]
        # a long division with independent younger work behind it
        vlmax = 8 * g.vlen // 64
        self.set_memory(0x3000, pack(rand_elems(C.FP64, vlmax, rng, p_special=0.0), 64))
        frames += [E.setvl(vlmax, 64, 8), E.load(8, 0x3000, sew=64),
                   E.div(C.DIV, 16, 8, 8, fmt=C.FP64)]
        vl32 = g.vlen // 32
        for k in range(6):
            frames += [E.setvl(vl32, 32, 1), E.load(1, 0x5000 + 0x100 * k),
                       E.fma(C.MACC, 2, 1, 1), E.store(2, 0x38000 + 0x100 * k)]
        frames += [E.setvl(vlmax, 64, 8), E.store(16, 0x39000, sew=64),
                   E.div(C.SQRT, 24, 0, 16, fmt=C.FP64), E.div(C.DIV, 8, 16, 24, fmt=C.FP64)]
        await self.send(frames)
