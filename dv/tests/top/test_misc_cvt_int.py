"""MISC CVT between FP and integer types: FP64, FP32, FP16 and BF16 to and
from int32, uint32, int64 and uint64, every static rounding mode and the
dynamic mode, on the directed elements of dv/env/ogv_cvt_values.py (the
integer boundaries 2^31 - 1, -2^31, 2^32 - 1, 2^63 - 1, -2^63, 2^64 - 1 and
0 as the FP values just inside and just outside them and at half a unit
from them, values that round to 0 or 1, NaNs, infinities, signed zeros,
subnormals; integer extremes and values inexact in the narrower formats)
and random elements, with the largest legal LMUL of the pair. Saturation,
NV and NX are checked against the reference model (softfloatpy)."""

import os

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fma_sweep import RM_DYNAMIC
from env.ogv_misc_sweep import OgvMiscSweep, cvt_pairs


@pyuvm.test()
class TestMiscCvtInt(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        s = OgvMiscSweep(self, "cvt_int")
        n_random = 64 if os.environ.get("OGV_ITER") else 8
        for stype, dtype in cvt_pairs(fp_dst=False):
            s.cvt_pair(stype, dtype, (0, 1, 2, 3, 4, RM_DYNAMIC), n_random)
        await self.send(s.frames)
