"""Tails of FP8 conversions at the largest groups: every direction and
format pair at its largest legal LMUL (widening: an 8-register destination
group, 16 destination beats per 2-beat register; narrowing: LMUL 8
sources), with VL at VLMAX, VLMAX - 1, one destination beat below VLMAX,
one element below that, and 1, so that the last destination beat is whole,
partial by one element, the beat before it, or the first: elements below VL
converted, elements at or above VL keeping the destination's old random
contents (programming model, tail-undisturbed; misc and convert pipe
chapter, byte-granular tail merge). Results against the reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import NARROW, WIDEN, OgvCvt8Sweep, max_lmul8, widths


@pyuvm.test()
class TestCvtFp8Tail(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvCvt8Sweep(self, "cvt_fp8_tail")
        bb = self.g.beat_bytes
        for fmt8 in (0, 1):
            for stype, dtype in WIDEN + NARROW:
                sw, dw = widths(stype, dtype)
                lmul = max_lmul8(stype, dtype)
                vlmax = lmul * self.g.vlen // sw
                per_dst_beat = bb * 8 // dw
                vals = [s.random_source(stype, fmt8) for _ in range(vlmax)]
                sats = (0,) if stype == 0 else (0, 1)
                for vl in (vlmax, vlmax - 1, vlmax - per_dst_beat, vlmax - per_dst_beat - 1, 1):
                    s.cvt8(stype, dtype, fmt8, sats, vals, (s.rng.randrange(5),), lmul=lmul,
                           vl=max(vl, 0))
                await s.flush()
