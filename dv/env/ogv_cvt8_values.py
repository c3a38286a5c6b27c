"""Directed and random source elements of the FP8 conversions (MISC CVT with
F8CVT; misc and convert pipe chapter, FP8 conversions), shared by the
converter bench and the top-level tests.

Widening: every FP8 code of the format (256).

Narrowing from FP32, FP16 or BF16 to E4M3 or E5M2, in the source format:

- every finite FP8 value of both signs and its neighbours (the source
  encodings just below and above it);
- the halfway point between each two neighbouring FP8 magnitudes (zero and
  the smallest subnormal included) and its neighbours: ties in RNE and RMM;
- the largest finite value (448, 57,344), the first value above it (480,
  65,536), the halfway point between them (464, 61,440), twice the first, and
  their neighbours;
- the subnormal range and below it: the smallest subnormal times 1/2, 1/4,
  3/4, 2^-8 and the source's own smallest subnormal and normal;
- zeros, infinities, quiet and signaling NaNs with several payloads and both
  signs, and the largest finite source values.
Random elements: any bit pattern of the source, or an exponent drawn around
the FP8 range (2^-20 to 2^18) with a random fraction.
"""

import functools
from fractions import Fraction

from model import consts as C
from model import fp8 as P
from model import fpexact as X

SRC_FMT = {C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}
WIDTH = {C.T_FP32: 32, C.T_FP16: 16, C.T_BF16: 16}
TWO = Fraction(2)


def _near(fmt, sign, mag):
    """The encodings of fmt nearest to sign x mag (mag > 0) from below and
    above, and one more on each side; finite encodings of that sign only."""
    out = set()
    w = C.FMT_WIDTH[fmt]
    for rm in (C.RDN, C.RUP):
        bits, _ = X.round_value(fmt, sign, mag, rm)
        for b in (bits - 1, bits, bits + 1):
            b &= (1 << w) - 1
            v = X.decode(fmt, b)
            if v.kind == "fin" and b >> (w - 1) == sign:
                out.add(b)
    return out


def _specials(fmt):
    eb, mb = X.GEOM[fmt]
    w = eb + mb + 1
    s = 1 << (w - 1)
    einf = ((1 << eb) - 1) << mb
    qbit = 1 << (mb - 1)
    vals = {0, s, einf, s | einf, einf | qbit, s | einf | qbit,
            einf | qbit | 1, s | einf | qbit | (qbit - 1),           # quiet NaN payloads
            einf | 1, s | einf | 1, einf | (qbit - 1), s | einf | (qbit >> 1),  # signaling
            einf - 1, s | (einf - 1),                                 # largest finite
            1, s | 1, (1 << mb) - 1, 1 << mb, s | (1 << mb)}          # subnormals, min normal
    return vals


def _fp8_mags(fmt8):
    """Sorted non-negative finite magnitudes of fmt8."""
    return sorted({P.decode(b, fmt8).mag for b in range(128) if P.decode(b, fmt8).kind == "fin"})


@functools.lru_cache(maxsize=None)
def _narrow_sources(stype, fmt8):
    fmt = SRC_FMT[stype]
    vals = _specials(fmt)
    mags = _fp8_mags(fmt8)
    beyond = {P.E4M3: Fraction(480), P.E5M2: Fraction(65536)}[fmt8]
    points = [m for m in mags if m]
    points += [(a + b) / 2 for a, b in zip(mags, mags[1:])]
    maxv = P.MAXVAL8[fmt8]
    points += [beyond, (maxv + beyond) / 2, 2 * beyond]
    min_sub = mags[1]
    points += [min_sub / 2, min_sub / 4, min_sub * 3 / 4, min_sub / 256]
    for sign in (0, 1):
        for m in points:
            vals |= _near(fmt, sign, m)
    return tuple(sorted(vals))


def narrow_sources(stype, fmt8):
    """Directed source encodings (sorted, a new list) of a narrowing to fmt8."""
    return list(_narrow_sources(stype, fmt8))


def widen_sources(fmt8):
    return list(range(256))


def random_narrow_source(stype, rng):
    """A random source element: any pattern, or one around the FP8 range."""
    fmt = SRC_FMT[stype]
    eb, mb = X.GEOM[fmt]
    bias = (1 << (eb - 1)) - 1
    if rng.random() < 0.3:
        return rng.getrandbits(eb + mb + 1)
    e = rng.randint(-20, 18)
    biased = min(max(e + bias, 1), (1 << eb) - 2)
    return (rng.getrandbits(1) << (eb + mb)) | (biased << mb) | rng.getrandbits(mb)
