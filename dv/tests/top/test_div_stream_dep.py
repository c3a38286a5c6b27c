"""Dependent DIV-class instructions back to back in the overlapped divide
unit (divide and square root chapter: beat j + 1 prepared while beat j
iterates; scoreboard and issue chapter, RAW per beat), in every format. The
unit prepares a beat's operands before the previous beat is written, so a
source that the previous instruction still computes must be waited for
(RAW), never read stale:

- LMUL-8 chain: DIV v0 = v16 / v8, SQRT v24 = sqrt(v0), DIV v0 = v24 / v8
  (each beat reads the beat the previous instruction writes; the third also
  overwrites the group the second reads, WAR);
- last beats into the next instruction: an LMUL-8 DIV into v0, then at
  LMUL 1 a SQRT of v7 (its last register, beats 14 and 15) and a DIV of the
  root by v7 (RAW on both instructions);
- an LMUL-2 DIV into v2-v3, then at LMUL 1 an RDIV of v3 (its second
  register: the first beat of the reader waits for the third beat of the
  writer) and a SQRT of that quotient;
- an FMA result divided and the quotient consumed by an FMA (RAW into and
  out of the divide unit at LMUL 8).

Operands are iterating normals with some biased random beats. Every result
group is stored and compared with the reference model, and the
end-of-test register dump as well; response back-pressure 20%."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_stim import ELEM_W, group_bytes, group_operands
from model import consts as C
from model import encode as E

FMTS = (C.FP64, C.FP32, C.FP16, C.BF16)


@pyuvm.test()
class TestDivStreamDep(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.cmd_gap = 0.0

    async def body(self):
        rng = self.cfg.rng("div_stream_dep")
        g = self.g
        beats = 8 * g.vreg_bytes // g.beat_bytes
        grp = 8 * g.vreg_bytes
        frames = []
        out = 0x20000

        def store(reg, sew):
            nonlocal out
            frames.append(E.store(reg, out, sew=sew))
            out += grp

        for n, fmt in enumerate(FMTS):
            sew = ELEM_W[fmt]
            vl8, vl2, vl1 = 8 * g.vlen // sew, 2 * g.vlen // sew, g.vlen // sew
            classes = [rng.choice(("iter", "iter", "iter", "mixed")) for _ in range(beats)]
            a, b = group_operands(g, fmt, classes, rng)
            src = 0x4000 + 0x2000 * n
            self.set_memory(src, group_bytes(a, fmt))
            self.set_memory(src + 0x1000, group_bytes(b, fmt))
            frames += [E.setvl(vl8, sew, 8), E.load(8, src, sew=sew),
                       E.load(16, src + 0x1000, sew=sew)]
            rm = rng.randrange(5)
            # LMUL-8 chain
            frames += [E.div(C.DIV, 0, 8, 16, fmt=fmt, rm=rm),
                       E.div(C.SQRT, 24, 0, 0, fmt=fmt, rm=rm),
                       E.div(C.DIV, 0, 8, 24, fmt=fmt, rm=rm)]
            store(0, sew)
            store(24, sew)
            # the last register of an LMUL-8 result read at LMUL 1
            frames += [E.div(C.DIV, 0, 16, 8, fmt=fmt, rm=rm),
                       E.setvl(vl1, sew, 1),
                       E.div(C.SQRT, 28, 0, 7, fmt=fmt, rm=rm),
                       E.div(C.DIV, 29, 7, 28, fmt=fmt, rm=rm)]
            store(28, sew)
            store(29, sew)
            # the second register of an LMUL-2 result read at LMUL 1
            frames += [E.setvl(vl2, sew, 2),
                       E.div(C.DIV, 2, 10, 18, fmt=fmt, rm=rm),
                       E.setvl(vl1, sew, 1),
                       E.div(C.RDIV, 4, 3, 11, fmt=fmt, rm=rm),
                       E.div(C.SQRT, 5, 0, 4, fmt=fmt, rm=rm)]
            for reg in (2, 3, 4, 5):
                store(reg, sew)
            # FMA into the divide unit and out of it
            frames += [E.setvl(vl8, sew, 8),
                       E.fma(C.MUL, 24, 8, 16, fmt=fmt),
                       E.div(C.DIV, 0, 8, 24, fmt=fmt, rm=rm),
                       E.fma(C.ADD, 24, 0, 8, fmt=fmt)]
            store(0, sew)
            store(24, sew)
        await self.send(frames)
