"""Legality of segmented and fault-only-first accesses (programming model,
Legality, Segmented accesses, Fault-only-first loads): NF > 0 on an indexed
load or store, NF x LMUL above 8 registers, VD + NF x LMUL above 32, FOF on a
store, a strided or an indexed load, bits 47:44 set, VD not aligned to LMUL,
SEW 8 on an FMA, DIV or MISC command: each completes TRAP with cause
ILLEGAL and writes nothing, the command behind it is FLUSHED, CLRTRAP ends
the trapped state. The limits themselves are legal: NF x LMUL = 8, VD + NF x
LMUL = 32, FOF with NF 8, every load and store kind at SEW 8 (FMT not
checked), SETVL at SEW 8 grants LMUL x VLEN / 8."""

import pyuvm

from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

UNIT, STRIDED, INDEXED = C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED


@pyuvm.test()
class TestSegIllegal(OgvSegBase):
    async def body(self):
        g = self.g
        await self.send(self.preload_frames())
        # (sew, lmul, frame, legal)
        ld, st = E.seg_load, E.seg_store
        cases = [
            (32, 1, ld(0, 0x1000, nf=2, funct=INDEXED), False),
            (32, 1, st(0, 0x1000, nf=8, funct=INDEXED), False),
            (32, 2, ld(0, 0x1000, nf=5), False),              # 10 registers
            (32, 4, ld(0, 0x1000, nf=3), False),              # 12 registers
            (16, 8, st(0, 0x1000, sew=16, nf=2), False),      # 16 registers
            (32, 4, ld(0, 0x1000, nf=2), True),               # 8 registers
            (32, 1, ld(25, 0x1000, nf=8), False),             # v25 + 8 > 32
            (32, 1, ld(24, 0x1000, nf=8), True),              # v24..v31
            (32, 2, st(28, 0x1000, nf=3), False),             # v28 + 6 > 32
            (32, 2, st(28, 0x1000, nf=3, funct=STRIDED, stride=64), False),
            (32, 2, st(26, 0x1000, nf=3), True),              # v26 + 6 = 32
            (32, 2, st(24, 0x1000, nf=4), True),
            (32, 2, ld(3, 0x1000, nf=2), False),              # VD not aligned to LMUL
            (32, 1, st(0, 0x1000, fof=1), False),             # FOF on a store
            (32, 1, ld(0, 0x1000, fof=1, funct=STRIDED, stride=8), False),
            (32, 1, ld(0, 0x1000, fof=1, funct=INDEXED), False),
            (32, 1, ld(0, 0x1000, nf=2, fof=1, funct=STRIDED, stride=8), False),
            (32, 1, ld(0, 0x1000, nf=8, fof=1), True),
            (32, 1, ld(0, 0x1000, nf=2, funct=STRIDED, stride=8), True),
        ]
        for bit in range(44, 48):                             # bits 47:44 reserved
            f = ld(0, 0x1000, nf=2)
            cases.append((32, 1, [f[0] | 1 << bit, f[1]], False))
            f = st(0, 0x1000, nf=2)
            cases.append((32, 1, [f[0] | 1 << bit, f[1]], False))
        # SEW 8: every load and store kind is legal, whatever FMT; other
        # classes are not (FMA, DIV and MISC without an FP8 operation)
        for fmt in range(4):
            w = E.vector_word(C.CLS_LOAD, UNIT, 4, fmt=fmt)
            cases.append((8, 1, [w, 0x1001], True))
        cases += [(8, 2, ld(4, 0x1003, sew=8, nf=3), True),
                  (8, 1, st(4, 0x1800, sew=8, nf=2, funct=STRIDED, stride=-3), True),
                  (8, 1, E.load(4, 0x1000, sew=16, funct=INDEXED, vs2=6), True),
                  (8, 1, E.store(4, 0x1900, sew=16, funct=INDEXED, vs2=6), True),
                  (8, 1, E.fma(C.ADD, 0, 1, 2, fmt=C.FP32), False),
                  (8, 1, E.div(C.DIV, 0, 1, 2, fmt=C.FP32), False),
                  (8, 1, E.misc(C.MVVV, 0, 0, 2, fmt=C.FP16), False)]
        frames = []
        hand = {}
        for k, (sew, lmul, frame, legal) in enumerate(cases):
            htag = 0x400 + k
            frame = [frame[0] | htag << 48] + frame[1:]
            hand[htag] = legal
            frames += [self.setvl(3, sew, lmul), frame,
                       E.store(20, 0x9000 + 0x40 * k, sew=32),  # FLUSHED after a trap
                       E.clrtrap()]
        # SETVL at SEW 8 grants LMUL x VLEN / 8
        grants = {}
        for lmul in (1, 2, 4, 8):
            frames.append(E.setvl_any(0xFFFF, 8, lmul, htag=0x500 + lmul))
            grants[0x500 + lmul] = lmul * g.vlen // 8
        for r in self.predict(frames):
            if r is None:
                continue
            if r.htag in hand:
                ok = r.status == C.ST_OK
                self.expect(ok == hand[r.htag] and (ok or r.cause == C.C_ILLEGAL),
                            f"case 0x{r.htag:x}: model gives {r}, legal {hand[r.htag]}")
            if r.htag in grants:
                self.expect(r.result == grants[r.htag], f"SETVL SEW 8: model gives {r}")
        await self.send(frames)
