"""Biased random source elements of the converter, per source type and pair.

FP sources: any bit pattern, special values, subnormals, values near one,
values around the destination's overflow threshold and smallest normal and
subnormal (FP destinations), values around the integer boundaries with
halves and quarters (integer destinations). Integer sources: the type's
boundaries and small offsets from them, values of random bit length (so
every magnitude appears), any bit pattern.
"""

import random
from fractions import Fraction

from model import consts as C
from model import cvt_arith as V
from model import fpexact as X

TWO = Fraction(2)
INT_EDGES = [0, 1, 2, 3, 2**11, 2**24, 2**31, 2**32, 2**53, 2**63, 2**64, 65504, 65520]


def fp_near(fmt, value, rng):
    """An FP element of fmt near value (rounded in a random mode), random sign
    when value is 0."""
    if value == 0:
        return rng.getrandbits(1) << (C.FMT_WIDTH[fmt] - 1)
    bits, _ = X.round_value(fmt, 1 if value < 0 else 0, abs(value), rng.randrange(5))
    return bits


class CvtOperandGen:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def fp(self, sfmt, dtype):
        rng = self.rng
        eb, mb = X.GEOM[sfmt]
        w = C.FMT_WIDTH[sfmt]
        s = rng.getrandbits(1)
        r = rng.random()
        emax = (1 << eb) - 1
        if r < 0.15:
            return rng.getrandbits(w)
        if r < 0.25:
            return (s << (w - 1)) | rng.choice(
                [0, emax << mb, (emax << mb) | (1 << (mb - 1)), (emax << mb) | 1,
                 (emax << mb) | rng.randrange(1, 1 << mb), 1, (1 << mb) - 1, 1 << mb,
                 ((emax - 1) << mb) | ((1 << mb) - 1)])
        if r < 0.35:
            return (s << (w - 1)) | rng.randrange(1, 1 << mb)
        if r < 0.5:
            e = ((1 << (eb - 1)) - 1) + rng.randint(-8, 8)
            return (s << (w - 1)) | (e << mb) | rng.getrandbits(mb)
        sign = -1 if s else 1
        if V.is_fp(dtype):
            deb, dmb = X.GEOM[V.FP_OF_TYPE[dtype]]
            dbias = (1 << (deb - 1)) - 1
            marks = [TWO ** (dbias + 1), TWO ** (1 - dbias), TWO ** (1 - dbias - dmb),
                     TWO ** (-dbias - dmb)]
            m = rng.choice(marks)
            off = Fraction(rng.randint(-64, 64), 1 << rng.randint(dmb + 1, dmb + 12))
            return fp_near(sfmt, sign * m * (1 + off), rng)
        signed, width = V.INT_OF_TYPE[dtype]
        edge = rng.choice([TWO ** (width - 1), TWO ** width, Fraction(0), Fraction(1),
                           TWO ** rng.randint(0, width)])
        off = Fraction(rng.randint(-8, 8), rng.choice([1, 2, 4]))
        return fp_near(sfmt, sign * edge + off, rng)

    def integer(self, stype):
        rng = self.rng
        signed, width = V.INT_OF_TYPE[stype]
        r = rng.random()
        if r < 0.3:
            v = rng.choice(INT_EDGES) + rng.randint(-3, 3)
            v = -v if signed and rng.random() < 0.5 else v
        elif r < 0.7:
            v = rng.getrandbits(rng.randint(1, width))
            v = -v if signed and rng.random() < 0.5 else v
        else:
            v = rng.getrandbits(width)
        return v & ((1 << width) - 1)

    def source(self, stype, dtype):
        if V.is_fp(stype):
            return self.fp(V.FP_OF_TYPE[stype], dtype)
        return self.integer(stype)
