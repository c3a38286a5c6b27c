"""Random command mix with FDOT4 (dv/env/ogv_mix_base.py with SEG_MIX set
and the FMA-class draw extended here, so that the other mixes keep their
command streams): at SEW 32, half the FMA-class draws are FDOT4 (random
format pair, rounding mode, vector-vector or vector-scalar, any aligned
registers, so FDOT4 overlaps its sources and chains with the loads,
stores, FMAs, divides and misc operations around it); at SEW 16 and 64 one
FMA-class draw in 20 is an FDOT4 (illegal: SEW 32 only), and one FDOT4 in
30 carries a reserved FP8 bit (F8CVT or SAT: illegal). SEW 8 is drawn in
SETVL, with the segmented, fault-only-first and plain SEW-8 loads and
stores of SEG_MIX; behind one SETVL to SEW 8 in two, an SEW-8 load of FP8
data (a pool of FP8 codes with special values, signalling NaNs and
infinities) into a random group. SETTRAP enables NV, OF, NX or a mix (zero
in one draw of five), so FDOT4 traps at its lowest element; CLRTRAP ends
the trapped stretches; the register file is compared with the model after
every trap, under random back-pressure."""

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

    def fp8_pool(self):
        rng = self.cfg.rng("fp8pool")
        words = []
        for _ in range(FP8_POOL_SPAN // 4):
            fmt = rng.randrange(2)
            words.append(word8([rand_fp8(fmt, rng, p_special=0.08, p_sub=0.1)
                                for _ in range(4)]))
        self.set_memory(FP8_POOL, pack(words, 32))

    def _mix_frames(self):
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
        w = frame[0]
        if w & 0xF == C.CLS_CFG and (w >> 4) & 0x3F == C.SETVL and (w >> 10) & 3 == 0:
            rng = self.cfg.rng(f"fp8load{n}")
            if rng.random() < 0.5:
                lmul = 1 << ((w >> 12) & 3)
                span = lmul * self.g.vreg_bytes
                base = FP8_POOL + rng.randrange(0, FP8_POOL_SPAN - span)
                return [E.seg_load(rng.randrange(0, 32, lmul), base, sew=8, htag=n, supp=1)]
        return []
