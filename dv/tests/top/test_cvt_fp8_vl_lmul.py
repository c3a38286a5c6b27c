"""FP8 conversions over VL and LMUL: every direction and format pair
(E4M3 and E5M2 with FP32, FP16 and BF16, both directions), narrowing with
SAT 0 and 1, at every legal LMUL (destination group at most 8 registers),
with VL 0, 1, a partial last beat and VLMAX (= LMUL x VLEN / SEW, SEW 8 for
an FP8 source), random destination and source groups that are aligned and
do not overlap, random rounding modes, on boundary and random sources.
Results, flags and tails against the reference model."""

import pyuvm

from env import ogv_cvt8_values as CV8
from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import NARROW, WIDEN, OgvCvt8Sweep, dst_regs, widths


def _groups(rng, lmul, dregs):
    """Aligned VS2 (LMUL) and VD (destination group) that do not overlap."""
    big = max(lmul, dregs)
    while True:
        vs2 = rng.randrange(0, 32, lmul)
        vd = rng.randrange(0, 32, dregs)
        if vd // big != vs2 // big:
            return vs2, vd


@pyuvm.test()
class TestCvtFp8VlLmul(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvCvt8Sweep(self, "cvt_fp8_vl")
        rng = s.rng
        bb = self.g.beat_bytes
        for fmt8 in (0, 1):
            for stype, dtype in WIDEN + NARROW:
                sw, dw = widths(stype, dtype)
                sats = (0,) if stype == 0 else (0, 1)
                pool = (CV8.widen_sources(fmt8) if stype == 0
                        else CV8.narrow_sources(stype, fmt8))
                for lmul in (1, 2, 4, 8):
                    dregs = dst_regs(stype, dtype, lmul)
                    if dregs > 8:
                        continue
                    vlmax = lmul * self.g.vlen // sw
                    # a partial last beat of the source and of the destination
                    per_beat = bb * 8 // max(sw, dw)
                    partial = rng.randrange(1, vlmax) if vlmax > 1 else 1
                    if partial % per_beat == 0:
                        partial = max(1, partial - 1)
                    for vl in (0, 1, partial, vlmax):
                        vals = [rng.choice(pool) for _ in range(vlmax)]
                        vs2, vd = _groups(rng, lmul, dregs)
                        s.cvt8(stype, dtype, fmt8, sats, vals, (rng.randrange(5),), lmul=lmul,
                               vl=vl, vs2=vs2, vd=vd)
                await s.flush()
