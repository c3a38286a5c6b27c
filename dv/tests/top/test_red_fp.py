"""Reductions, every operation and format: REDUSUM, REDOSUM, REDMAX and
REDMIN in FP64, FP32, FP16 and BF16, and the widening sums (REDUSUM and
REDOSUM, FP16 and BF16 into FP32), each in the five static rounding modes
and the dynamic mode, over source vectors of every kind of
dv/env/ogv_red_stim.py (random with special values and subnormals, sums
that overflow, that land in the subnormal range, that cancel exactly and
nearly, NaNs and infinities, small integers, one large value among small
ones, signed zeros), LMUL and VL drawn per case (full, partial and single-element VL).
Each result (element 0 of the destination), the undisturbed rest of the
destination and every response's flags are compared with the reference
model (dv/env/ogv_red_base.py); a few cases take the seed from the
destination or read a source group that holds the destination."""

import pyuvm

from env import ogv_red_stim as S
from env.ogv_red_base import DST_REG, OgvRedBase, RedCase
from model import consts as C
from model import reduce as R

RMS = (C.RNE, C.RTZ, C.RDN, C.RUP, C.RMM, C.RM_DYN)


@pyuvm.test()
class TestRedFp(OgvRedBase):
    def draw_vl(self, rng, vmax):
        r = rng.random()
        if r < 0.3:
            return vmax
        if r < 0.4:
            return 1
        return rng.randint(1, vmax)

    def cases(self, rng):
        out = []
        combos = [(f, fn, 0) for f in (C.FP64, C.FP32, C.FP16, C.BF16) for fn in R.FUNCTS]
        combos += [(f, fn, 1) for f in (C.FP16, C.BF16) for fn in (R.REDUSUM, R.REDOSUM)]
        for fmt, funct, widen in combos:
            for n, kind in enumerate(S.KINDS):
                for rm in RMS if n % 2 == 0 else RMS[::-1][:3]:
                    lmul = rng.choice((1, 2, 4) if widen else (1, 2, 4, 8))
                    sew = C.FMT_WIDTH[fmt]
                    vmax = self.vlmax(sew, lmul)
                    vl = self.draw_vl(rng, vmax)
                    sfmt = C.FP32 if widen else fmt
                    out.append(RedCase(funct, fmt, lmul, vl, S.vector(kind, fmt, vmax, rng),
                                       S.seed(kind, sfmt, rng), rm=rm, widen=widen,
                                       dyn_rm=rng.randrange(5), label=kind))
        # the seed in the destination itself; the destination inside the source group
        for k, (fmt, funct, widen) in enumerate(combos):
            sew = C.FMT_WIDTH[fmt]
            vmax = self.vlmax(sew, 1)
            c = RedCase(funct, fmt, 1, self.draw_vl(rng, vmax), S.vector("random", fmt, vmax, rng),
                        0, rm=rng.randrange(5), widen=widen, label="overlap")
            if k % 2:
                c.seed_in_dst = True
                c.label = "seed in vd"
            out.append(c)
        return out

    async def body(self):
        rng = self.cfg.rng("redfp")
        cases = self.cases(rng)
        # overlap cases run one per batch: the source group is the destination
        main = [c for c in cases if c.label not in ("overlap",)]
        await self.run_cases(main, rng, "operations x formats x modes")
        for c in [c for c in cases if c.label == "overlap"]:
            c.src = DST_REG
            await self.run_cases([c], rng, "destination in the source group")
