"""FDOT4 values: every E4M3 / E5M2 format pair, every rounding mode (static
and dynamic), vector-vector and vector-scalar, LMUL 1 at VL = VLMAX. The
sources are loaded at SEW 8 and the FP32 accumulator at SEW 32; each
result group is stored at SEW 32 and compared with the reference model,
and the flags with each response. Elements are drawn from operand kinds
(random, special codes, cancelling products, zero products, infinite terms
and NaNs, the accumulator at the largest finite FP32 magnitude, tiny
accumulators beside the smallest products), and for every pair and mode a
directed set walks the rows of the programming model's FDOT4 special-case
table: a NaN among the eight FP8 operands or in the accumulator (quiet and
signalling), inf x 0 (also beside a NaN), infinite terms of both signs
(products and the accumulator), infinite terms of one sign, signed zero
sums (every term zero of one sign, mixed signs), products that cancel
beside a non-zero accumulator (the accumulator exactly), and sums that
round past the largest finite FP32 value."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fp8_stim import (E4M3, E5M2, FLT_MAX, FORMAT_PAIRS, INF8, INF32, MAXFIN8, NAN8,
                              ONE8, QNAN32, RM_DYNAMIC, SNAN32, OgvFdot4Sweep, word8)

NEG8 = 0x80
SIGN32 = 1 << 31


def directed(fa, fb):
    """(a word, b word, accumulator) rows of the special-case table."""
    one_a, one_b = ONE8[fa], ONE8[fb]
    w1a, w1b = word8([one_a] * 4), word8([one_b] * 4)
    rows = [
        (word8([NAN8[fa][0], one_a, one_a, one_a]), w1b, 0x3F800000),   # NaN in a
        (w1a, word8([one_b, one_b, one_b, NAN8[fb][-1]]), 0x3F800000),  # NaN in b
        (w1a, w1b, QNAN32),                                             # quiet NaN c
        (w1a, w1b, SNAN32),                                             # signalling c: NV
        (w1a, w1b, INF32),                                              # c infinite
        (word8([one_a, one_a ^ NEG8, 0, 0]), word8([one_b, one_b, 0, 0]),
         0x40400000),                                                   # cancel: c exactly
        (word8([0, 0, 0, 0]), word8([0, 0, 0, 0]), 0),                  # all +0: +0
        (word8([NEG8] * 4), word8([0] * 4), SIGN32),                    # all -0: -0
        (word8([NEG8, 0, 0, 0]), word8([0] * 4), 0),                    # mixed: +0 (-0 RDN)
        (word8([one_a, one_a ^ NEG8, 0, 0]), word8([one_b, one_b, 0, 0]),
         SIGN32),                                                       # cancel, c -0
        (word8([MAXFIN8[fa]] * 4), word8([MAXFIN8[fb]] * 4), FLT_MAX),  # RUP/RMM: OF
        (word8([MAXFIN8[fa] | NEG8] * 4), word8([MAXFIN8[fb]] * 4),
         FLT_MAX | SIGN32),                                             # RDN: -inf
        (word8([1, 1, 1, 1]), word8([1, 1, 1, 1]), 1),                  # tiny c, tiny products
        (word8([1 | NEG8, 0, 0, 0]), word8([1, 0, 0, 0]), 0x00000001),  # tiny cancellation
    ]
    if fa == E5M2:
        inf = word8([INF8, one_a, 0, 0])
        rows += [(inf, word8([one_b, one_b, 0, 0]), 0),                 # +inf
                 (inf, word8([0, one_b, 0, 0]), 0),                     # inf x 0: NV
                 (inf, word8([NEG8 | one_b, 0, 0, 0]), INF32),          # -inf + inf: NV
                 (word8([INF8, INF8, 0, 0]), word8([one_b, NEG8 | one_b, 0, 0]), 0),
                 (word8([INF8, NAN8[fa][0], 0, 0]), word8([0, one_b, 0, 0]), 0)]
    if fb == E5M2:
        rows += [(w1a, word8([INF8 | NEG8, one_b, one_b, one_b]), INF32 | SIGN32),
                 (word8([0, one_a, one_a, one_a]), word8([INF8, one_b, one_b, one_b]),
                  QNAN32),                                              # inf x 0 and NaN
                 (w1a, word8([INF8, one_b, one_b, one_b]), INF32 | SIGN32)]
    return rows


@pyuvm.test()
class TestFdot4Fp(OgvBaseTest):
    async def body(self):
        s = OgvFdot4Sweep(self, "fdot4_fp")
        n = s.vlmax(1)
        for fa, fb in FORMAT_PAIRS:
            rows = directed(fa, fb)
            for rm in (0, 1, 2, 3, 4, RM_DYNAMIC):
                for form in ("vv", "vs"):
                    s.case(fa, fb, rm, form)
                for k in range(0, len(rows), n):
                    s.case(fa, fb, rm, "vv", elems=rows[k:k + n])
        self.logger.info(f"{s.count} FDOT4 cases")
        await self.send(s.frames)
