"""Random command mix with FDOT4 (dv/env/ogv_mix_base.py with SEG_MIX set
and the FMA-class draw and the frames behind a command extended here, so
that the other mixes keep their command streams): at SEW 32, half the
FMA-class draws are FDOT4 (random format pair, rounding mode,
vector-vector or vector-scalar, any aligned registers, so FDOT4 overlaps
its sources and chains with the loads, stores, FMAs, divides and misc
operations around it); at SEW 16 and 64 one FMA-class draw in 20 is an
FDOT4 (illegal: SEW 32 only), and one FDOT4 in 30 carries a reserved FP8
bit (F8CVT or SAT: illegal). Behind one command in eight an FP8 sequence:
sometimes CLRTRAP, SEW-8 loads of a pool of FP8 codes (special values,
signalling NaNs, infinities), SETVL to SEW 32 at a random LMUL and VL, one
to three FDOT4 (chained onto the loads and onto each other), sometimes an
FP32 store, and a SETVL back to the generator's configuration. SEW 8 is
also drawn in SETVL, with the segmented, fault-only-first and plain SEW-8
loads and stores of SEG_MIX (and, behind one such SETVL in two, a load of
the pool). SETTRAP enables NV, OF, NX or a mix (zero in one draw of five),
so FDOT4 traps at its lowest element; CLRTRAP ends the trapped stretches;
the register file is compared with the model after every trap, under
random back-pressure."""

import copy
from collections import Counter

import pyuvm

from env.ogv_fp8_stim import FORMAT_PAIRS, rand_fp8, word8
from env.ogv_mix_base import OgvMixBase
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

FP8_POOL, FP8_POOL_SPAN = 0xD000, 0x3000  # below the store area, above the index tables


@pyuvm.test()
class TestRandomMixFp8(OgvMixBase):
    TRAP_ENABLES = (0, C.NV, C.OF, C.NX, C.NV | C.OF)
    SEG_MIX = True

    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    def mix_chunks(self):
        """The mix, and a count of what the model makes of its FDOT4s (logged;
        the mix must hold executed FDOT4s, FDOT4 traps and illegal FDOT4s)."""
        chunks = super().mix_chunks()
        shadow = copy.deepcopy(self.sb.model)
        n = Counter()
        for frames, _ in chunks:
            for f in frames:
                out = shadow.execute(f)
                fdot4 = out.kind.startswith("FDOT4")
                st = out.rsp.status if out.rsp is not None else C.ST_OK
                n["FDOT4 OK"] += fdot4 and st == C.ST_OK
                n["FDOT4 TRAP"] += fdot4 and st == C.ST_TRAP
                n["FDOT4 ILLEGAL"] += out.kind.startswith("ILLEGAL(FDOT4") or (
                    out.kind.startswith("ILLEGAL(reserved bits 47:40 (FDOT4"))
        self.logger.info(f"FP8 mix: {dict(n)}")
        ok = n["FDOT4 OK"] >= 20 and n["FDOT4 TRAP"] >= 2 and n["FDOT4 ILLEGAL"] >= 1
        self.check(ok, f"expectation: the mix holds too few FDOT4 cases: {dict(n)}")
        return chunks

    def fp8_pool(self):
        rng = self.cfg.rng("fp8pool")
        words = []
        for _ in range(FP8_POOL_SPAN // 4):
            fmt = rng.randrange(2)
            words.append(word8([rand_fp8(fmt, rng, p_special=0.08, p_sub=0.1)
                                for _ in range(4)]))
        self.set_memory(FP8_POOL, pack(words, 32))

    def _mix_frames(self):
        self.vtype = (8, 2, 0)  # the generator's first SETVL: VL 8, SEW 32, LMUL 1
        self.fp8_pool()
        return super()._mix_frames()

    def fma_frame(self, rng, fmt, sew, lmul, n, supp):
        if sew == 32 and rng.random() < 0.5 or sew != 32 and rng.random() < 0.05:
            regs = list(range(0, 32, lmul))
            fa, fb = rng.choice(FORMAT_PAIRS)
            scalar = rng.getrandbits(64) if rng.random() < 0.3 else None
            f = E.fdot4(rng.choice(regs), rng.choice(regs), rng.choice(regs), fa, fb,
                        rm=rng.choice((0, 1, 2, 3, 4, 7)), scalar=scalar, htag=n, supp=supp)
            if rng.random() < 1 / 30:
                f[0] |= 1 << rng.choice((46, 47))
            return f
        return super().fma_frame(rng, fmt, sew, lmul, n, supp)

    def after_frame(self, n, frame):
        """Behind one frame in eight, an FP8 sequence: sometimes CLRTRAP, SEW-8
        loads of the FP8 pool (a and b), SETVL to SEW 32 at a random LMUL and
        VL, one to three FDOT4 and sometimes an FP32 store of the result, then
        a SETVL back to the generator's configuration (tracked from its SETVL
        frames), so that the generator's later commands keep their SEW. Behind
        a SETVL to SEW 8, one in two times an SEW-8 load of the pool."""
        w = frame[0]
        rng = self.cfg.rng(f"fp8seq{n}")
        out = []
        if w & 0xF == C.CLS_CFG and (w >> 4) & 0x3F == C.SETVL:
            self.vtype = ((w >> 16) & 0xFFFF, (w >> 10) & 3, (w >> 12) & 3)
            if (w >> 10) & 3 == 0 and rng.random() < 0.5:
                lmul = 1 << ((w >> 12) & 3)
                out.append(self.pool_load(rng, rng.randrange(0, 32, lmul), lmul, n))
        if rng.random() >= 1 / 8:
            return out
        g = self.g
        lmul = rng.choice((1, 2, 4, 8))
        regs = list(range(0, 32, lmul))
        vlmax = lmul * g.vlen // 32
        if rng.random() < 0.5:
            out.append(E.clrtrap(htag=n))
        va, vb = rng.choice(regs), rng.choice(regs)
        if rng.random() < 0.6:
            out += [E.setvl_any(4 * vlmax, 8, lmul, htag=n, supp=1),
                    self.pool_load(rng, va, lmul, n), self.pool_load(rng, vb, lmul, n)]
        out.append(E.setvl(rng.choice((vlmax, rng.randint(0, vlmax))), 32, lmul, htag=n,
                           supp=1))
        vd = rng.choice(regs)
        for _ in range(rng.randint(1, 3)):
            fa, fb = rng.choice(FORMAT_PAIRS)
            scalar = rng.getrandbits(64) if rng.random() < 0.25 else None
            out.append(E.fdot4(vd, va, vb, fa, fb, rm=rng.choice((0, 1, 2, 3, 4, 7)),
                               scalar=scalar, htag=n))
            if rng.random() < 0.3:
                vd = rng.choice(regs)
        if rng.random() < 0.4:
            out.append(E.store(vd, rng.randrange(0x10000, 0x30000), sew=32, htag=n))
        avl, sew_code, lmul_code = self.vtype
        w = E.common_word(C.CLS_CFG, C.SETVL, htag=n, supp=1)
        out.append([w | (sew_code << 10) | (lmul_code << 12) | (avl << 16)])
        return out

    def pool_load(self, rng, reg, lmul, n):
        span = lmul * self.g.vreg_bytes
        return E.seg_load(reg, FP8_POOL + rng.randrange(0, FP8_POOL_SPAN - span), sew=8,
                          htag=n, supp=1)
