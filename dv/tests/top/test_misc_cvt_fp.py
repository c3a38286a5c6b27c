"""MISC CVT between FP formats: every pair of FP64, FP32, FP16 and BF16
(equal formats included), every static rounding mode and the dynamic mode,
on the directed elements of dv/env/ogv_cvt_values.py (NaN payloads and
signs, signed zeros, infinities, subnormals; narrowing at the destination's
overflow threshold and rounding boundary, at its smallest normal, in its
subnormal range and below it, with neighbours) and random elements, with the
largest legal LMUL of the pair (widening writes a group twice or four times
the source's registers, narrowing half or a quarter). Results and flags are
checked against the reference model (softfloatpy, the exact BF16 path)."""

import os

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import RM_DYNAMIC
from env.ogv_misc_sweep import OgvMiscSweep, cvt_pairs


@pyuvm.test()
class TestMiscCvtFp(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvMiscSweep(self, "cvt_fp")
        n_random = 64 if os.environ.get("OGV_ITER") else 8
        for stype, dtype in cvt_pairs(fp_dst=True):
            s.cvt_pair(stype, dtype, (0, 1, 2, 3, 4, RM_DYNAMIC), n_random)
        await self.send(s.frames)
