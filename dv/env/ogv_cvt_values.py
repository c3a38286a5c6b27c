"""Directed and random source elements of MISC CVT, per source and destination
type (misc and convert pipe chapter, conversion semantics).

FP sources: the named special encodings (zeros, infinities, quiet and
signaling NaNs with payloads and both signs, smallest and largest subnormals
and normals, one); for an integer destination the integer boundaries of the
type (2^31 - 1, -2^31, 2^32 - 1, 2^63 - 1, -2^63, 2^64 - 1, 0) as the FP
values nearest below and above them and their neighbours (just inside and
just outside the range), and small values that round to 0 or 1 in some
modes (+-0.5, +-0.75, 1.5, 2.5, -1); for a narrower FP destination the
destination's largest finite value and its overflow rounding boundary, the
smallest normal, the smallest subnormal, half of it and 1.5 times it, each
with its neighbours in the source format (narrowing into the subnormal range
and at overflow). Integer sources: 0, 1, -1, the type's extremes and their
neighbours, 2^11 + 1, 2^24 + 1, 2^53 + 1 (inexact in the narrower formats),
65504 and 65520 (FP16 largest finite value and overflow boundary).
Random elements come from the testbench's FP generator or random integers of
random bit length.
"""

from fractions import Fraction

from model import consts as C
from model import cvt_arith as V
from model import fpexact as X

from .ogv_stim import rand_fp, specials

TWO = Fraction(2)
INT_BOUNDS = {  # (signed, width) -> boundaries named by the chapter
    (True, 32): [2**31 - 1, -2**31],
    (False, 32): [2**32 - 1, 0],
    (True, 64): [2**63 - 1, -2**63],
    (False, 64): [2**64 - 1, 0],
}
SMALL = [Fraction(1, 2), Fraction(-1, 2), Fraction(3, 4), Fraction(-3, 4), Fraction(3, 2),
         Fraction(5, 2), Fraction(-1), Fraction(-5, 2)]


def _fp_mask(fmt):
    return (1 << C.FMT_WIDTH[fmt]) - 1


def _near(fmt, value):
    """FP encodings of fmt nearest to value (below and above) and their
    neighbours, finite ones only."""
    sign = 1 if value < 0 else 0
    mag = abs(Fraction(value))
    if mag == 0:  # both zeros and the smallest subnormals
        w = C.FMT_WIDTH[fmt]
        return {0, 1, 1 << (w - 1), (1 << (w - 1)) | 1}
    out = set()
    for rm in (C.RDN, C.RUP, C.RTZ):
        bits, _ = X.round_value(fmt, sign, mag, rm)
        for b in (bits - 1, bits, bits + 1):
            b &= _fp_mask(fmt)
            if X.decode(fmt, b).kind == "fin" and (b >> (C.FMT_WIDTH[fmt] - 1)) == sign:
                out.add(b)
    return out


def fp_sources(sfmt, dtype):
    vals = set(specials(sfmt))
    if not V.is_fp(dtype):
        signed, width = V.INT_OF_TYPE[dtype]
        for b in INT_BOUNDS[(signed, width)]:
            vals |= _near(sfmt, b)
            vals |= _near(sfmt, Fraction(b) + Fraction(1, 2))
            vals |= _near(sfmt, Fraction(b) - Fraction(1, 2))
        for v in SMALL:
            vals |= _near(sfmt, v)
        return sorted(vals)
    dfmt = V.FP_OF_TYPE[dtype]
    deb, dmb = X.GEOM[dfmt]
    dbias = (1 << (deb - 1)) - 1
    maxfin = (TWO - TWO ** -dmb) * TWO ** dbias
    ovf = (TWO - TWO ** -(dmb + 1)) * TWO ** dbias  # rounds to infinity in RNE
    min_norm = TWO ** (1 - dbias)
    min_sub = TWO ** (1 - dbias - dmb)
    for m in (maxfin, ovf, min_norm, min_sub, min_sub / 2, min_sub * 3 / 2,
              min_norm - min_sub / 2, min_sub * 5 / 2):
        for s in (1, -1):
            vals |= _near(sfmt, s * m)
    return sorted(vals)


def int_sources(stype):
    signed, width = V.INT_OF_TYPE[stype]
    lo, hi = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    vals = {0, 1, 2, 3, 2**11 + 1, 2**24 + 1, 65504, 65519, 65520, hi, hi - 1, lo, lo + 1}
    if width == 64:
        vals |= {2**53 + 1, 2**63 - 1, 2**63 + 1 if not signed else 2**62 + 1}
    if signed:
        vals |= {-1, -(2**24 + 1), -65520}
    mask = (1 << width) - 1
    return sorted(v & mask for v in vals if lo <= v <= hi)


def directed(stype, dtype):
    """Directed source elements (bit patterns of stype) for one pair."""
    if V.is_fp(stype):
        return fp_sources(V.FP_OF_TYPE[stype], dtype)
    return int_sources(stype)


def random_source(stype, rng):
    if V.is_fp(stype):
        return rand_fp(V.FP_OF_TYPE[stype], rng, p_special=0.1, p_sub=0.15)
    signed, width = V.INT_OF_TYPE[stype]
    v = rng.getrandbits(rng.randint(1, width))
    if signed and rng.random() < 0.5:
        v = -v
    return v & ((1 << width) - 1)
