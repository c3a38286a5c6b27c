"""Reductions chained with other work, back to back without waiting: a
load of the source group, the reduction reading it (chained behind the
load), a store of the destination (chained behind the reduction), in
strips that reuse the register groups, so that the next strip's load
overwrites a group an older reduction still reads (WAR), the next
reduction writes a destination an older store still reads (WAR) and an
older reduction wrote (WAW); a reduction whose seed is the previous
reduction's destination (RAW on the seed), a reduction of an FMA's result
group, and an FMA that reads a reduction's destination. FP32 and FP64 at
LMUL 8 and 1, FP16 widening at LMUL 4, all four functions. The stored
results (memory) and the final register file are compared with the
reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E
from model import reduce as R


@pyuvm.test()
class TestRedChain(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("redchain")
        g = self.g
        frames = []
        src = 0x4000
        dst = 0x20000
        plans = ((C.FP32, 8, 0, 6), (C.FP64, 1, 0, 8), (C.FP16, 4, 1, 6), (C.FP32, 1, 0, 8),
                 (C.FP64, 8, 0, 4))
        for fmt, lmul, widen, strips in plans:
            sew = C.FMT_WIDTH[fmt]
            vl = lmul * g.vlen // sew
            dw = 32 if widen else sew
            n = vl * strips
            self.set_memory(src, pack([rand_fp(fmt, rng, p_special=0.03) for _ in range(n)],
                                      sew))
            seeds = [rand_fp(C.FP32 if widen else fmt, rng) for _ in range(strips)]
            self.set_memory(src + 0x4000, pack(seeds, dw))
            frames.append(E.setvl(vl, sew, lmul))
            for s in range(strips):
                grp = (0, 8)[s % 2]
                vd = 16 + s % 2
                funct = R.FUNCTS[s % 4] if not widen else (R.REDUSUM, R.REDOSUM)[s % 2]
                off = s * vl * sew // 8
                frames.append(E.load(grp, src + off, sew=sew))
                # the seed: loaded (element 0 of v20), or the previous destination
                if s % 3 == 2:
                    vs1 = 16 + (s - 1) % 2
                else:
                    frames += [E.setvl(1, dw, 1), E.load(20, src + 0x4000 + s * dw // 8, sew=dw),
                               E.setvl(vl, sew, lmul)]
                    vs1 = 20
                frames.append(E.reduction(funct, vd, vs1, grp, fmt=fmt, widen=widen))
                # the whole destination register (result and undisturbed rest)
                one = E.setvl(g.vlen // sew, sew, 1)
                frames += [one, E.store(vd, dst, sew=sew)]
                dst += g.vreg_bytes
                if s % 4 == 3 and not widen:
                    # an FMA writes a group, a reduction reads it at once; an FMA reads vd
                    frames += [E.setvl(vl, sew, lmul), E.fma(C.MUL, 24, grp, grp, fmt=fmt),
                               E.reduction(R.REDUSUM, 18, vs1, 24, fmt=fmt),
                               one, E.fma(C.ADD, 26, vd, vd, fmt=fmt),
                               E.store(18, dst, sew=sew)]
                    dst += g.vreg_bytes
                frames.append(E.setvl(vl, sew, lmul))
            src += 0x6000
            if src > 0x18000:
                src = 0x4000
        await self.send(frames)
