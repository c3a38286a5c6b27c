"""MISC CVT with F8CVT (programming model, FP8 conversions; misc and convert
pipe chapter, FP8 conversions): every direction and format pair, widening
E4M3 and E5M2 to FP32, FP16 and BF16 (every FP8 code) and narrowing FP32,
FP16 and BF16 to E4M3 and E5M2 (boundary values of dv/env/ogv_cvt8_values.py:
every FP8 value and its neighbours in the source format, halfway points,
the largest finite values and just above them, the subnormal range and
below it, NaN payloads, signaling NaNs, infinities, zeros; and random
values), in every static rounding mode and the dynamic mode, narrowing with
SAT 0 and 1, at the largest legal LMUL of the pair. Results, flags and the
tail above VL are checked against the reference model (fp8.py, round to
nearest cross-checked against ml-dtypes). CI mode converts a sample of the
narrowing boundary values (two source groups per pair); with OGV_ITER set
(run.py --long) every boundary value."""

import os

import pyuvm

from env import ogv_cvt8_values as CV8
from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import NARROW, WIDEN, OgvCvt8Sweep, max_lmul8, widths
from env.ogv_fma_sweep import RM_DYNAMIC

RMS = (0, 1, 2, 3, 4, RM_DYNAMIC)
FP8 = (0, 1)  # F8A: E4M3, E5M2


@pyuvm.test()
class TestCvtFp8(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvCvt8Sweep(self, "cvt_fp8")
        full = bool(os.environ.get("OGV_ITER"))
        for fmt8 in FP8:
            for stype, dtype in WIDEN:
                vals = CV8.widen_sources(fmt8)
                s.rng.shuffle(vals)
                s.cvt8(stype, dtype, fmt8, (0,), vals, RMS[:2] + (RM_DYNAMIC,))
                await s.flush()
            for stype, dtype in NARROW:
                sw, _ = widths(stype, dtype)
                vlmax = max_lmul8(stype, dtype) * self.g.vlen // sw
                vals = CV8.narrow_sources(stype, fmt8)
                s.rng.shuffle(vals)
                if not full:
                    vals = vals[:2 * vlmax - 8]
                vals += [CV8.random_narrow_source(stype, s.rng) for _ in range(8)]
                chunk = 4 * vlmax
                for k in range(0, len(vals), chunk):
                    s.cvt8(stype, dtype, fmt8, (0, 1), vals[k:k + chunk], RMS)
                    await s.flush()
