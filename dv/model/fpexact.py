"""Exact IEEE 754 arithmetic with fractions.Fraction and a single rounding step.

Used for BF16 results in every rounding mode (and as an independent cross-check
of softfloatpy in the model self-test). Tininess is detected after rounding;
underflow is raised when the result is tiny and inexact; NaN results are the
canonical quiet NaN of the format.
"""

from fractions import Fraction
from math import isqrt

from . import consts as C

# (exponent bits, stored mantissa bits) per format
GEOM = {C.FP64: (11, 52), C.FP32: (8, 23), C.FP16: (5, 10), C.BF16: (8, 7)}
QNAN = {C.FP64: 0x7FF8000000000000, C.FP32: 0x7FC00000, C.FP16: 0x7E00, C.BF16: 0x7FC0}


class Val:
    """Decoded FP value: kind 'nan' | 'inf' | 'fin'; mag is a Fraction >= 0."""

    __slots__ = ("kind", "sign", "mag", "snan")

    def __init__(self, kind, sign=0, mag=Fraction(0), snan=False):
        self.kind = kind
        self.sign = sign
        self.mag = mag
        self.snan = snan

    def neg(self):
        return Val(self.kind, self.sign ^ 1, self.mag, self.snan)

    def is_zero(self):
        return self.kind == "fin" and self.mag == 0


def decode(fmt, bits):
    eb, mb = GEOM[fmt]
    w = 1 + eb + mb
    sign = (bits >> (w - 1)) & 1
    exp = (bits >> mb) & ((1 << eb) - 1)
    man = bits & ((1 << mb) - 1)
    bias = (1 << (eb - 1)) - 1
    if exp == (1 << eb) - 1:
        if man == 0:
            return Val("inf", sign)
        return Val("nan", sign, snan=not (man >> (mb - 1)) & 1)
    if exp == 0:
        return Val("fin", sign, Fraction(man, 1 << mb) * Fraction(2) ** (1 - bias))
    return Val("fin", sign, Fraction((1 << mb) | man, 1 << mb) * Fraction(2) ** (exp - bias))


def _round_int(q, sign, rm):
    """Round a non-negative Fraction q to an integer in mode rm (sign of the value given)."""
    n = q.numerator // q.denominator
    rem = q - n
    if rem == 0:
        return n, False
    if rm == C.RNE:
        up = rem > Fraction(1, 2) or (rem == Fraction(1, 2) and (n & 1))
    elif rm == C.RMM:
        up = rem >= Fraction(1, 2)
    elif rm == C.RTZ:
        up = False
    elif rm == C.RDN:
        up = bool(sign)
    elif rm == C.RUP:
        up = not sign
    else:
        raise ValueError(f"rounding mode {rm}")
    return n + (1 if up else 0), True


def _ilog2(q):
    """floor(log2(q)) of a positive Fraction."""
    e = q.numerator.bit_length() - q.denominator.bit_length()
    if Fraction(2) ** e > q:
        e -= 1
    while Fraction(2) ** (e + 1) <= q:
        e += 1
    return e


def pack_inf(fmt, sign):
    eb, mb = GEOM[fmt]
    return (sign << (eb + mb)) | (((1 << eb) - 1) << mb)


def pack_maxfin(fmt, sign):
    eb, mb = GEOM[fmt]
    return (sign << (eb + mb)) | (((1 << eb) - 2) << mb) | ((1 << mb) - 1)


def round_value(fmt, sign, mag, rm):
    """Round sign x mag (mag a Fraction > 0) once into fmt. Returns (bits, flags)."""
    eb, mb = GEOM[fmt]
    bias = (1 << (eb - 1)) - 1
    emin = 1 - bias
    emax = bias
    e = _ilog2(mag)
    flags = 0
    # tininess after rounding: round to mb+1 bits with an unbounded exponent range
    q_unb = Fraction(2) ** (e - mb)
    n_unb, _ = _round_int(mag / q_unb, sign, rm)
    tiny = n_unb * q_unb < Fraction(2) ** emin
    quantum = Fraction(2) ** (max(e, emin) - mb)
    n, inexact = _round_int(mag / quantum, sign, rm)
    r = n * quantum
    if r >= Fraction(2) ** (emax + 1):
        flags |= C.OF | C.NX
        to_inf = (rm in (C.RNE, C.RMM) or (rm == C.RUP and not sign)
                  or (rm == C.RDN and sign))
        return (pack_inf(fmt, sign) if to_inf else pack_maxfin(fmt, sign)), flags
    if inexact:
        flags |= C.NX
        if tiny:
            flags |= C.UF
    if r == 0:
        return sign << (eb + mb), flags
    if r < Fraction(2) ** emin:
        man = r / Fraction(2) ** (emin - mb)
        assert man.denominator == 1
        return (sign << (eb + mb)) | int(man), flags
    er = _ilog2(r)
    man = r / Fraction(2) ** (er - mb)
    assert man.denominator == 1
    return ((sign << (eb + mb)) | ((er + bias) << mb) | (int(man) - (1 << mb))), flags


def _signed(v):
    return -v.mag if v.sign else v.mag


def _exact_zero_sign(terms_zero_signs, all_zero, rm):
    """Sign of an exact zero sum: the common sign when every term is a zero of
    that sign, otherwise +0 (-0 in RDN)."""
    if all_zero and len(set(terms_zero_signs)) == 1:
        return terms_zero_signs[0]
    return 1 if rm == C.RDN else 0


def _finish(fmt, exact, zero_sign, rm, flags=0):
    if exact == 0:
        eb, mb = GEOM[fmt]
        return zero_sign << (eb + mb), flags
    bits, f = round_value(fmt, 1 if exact < 0 else 0, abs(exact), rm)
    return bits, flags | f


def _nan_result(fmt, *vals, extra_nv=False):
    nv = extra_nv or any(v.kind == "nan" and v.snan for v in vals)
    return QNAN[fmt], (C.NV if nv else 0)


def fma(fmt, x, y, z, rm):
    """x * y + z with one rounding (operands as Val)."""
    inf_zero = ((x.kind == "inf" and y.is_zero()) or (y.kind == "inf" and x.is_zero()))
    if x.kind == "nan" or y.kind == "nan":
        return _nan_result(fmt, x, y, z)
    if z.kind == "nan":
        return _nan_result(fmt, x, y, z, extra_nv=inf_zero)
    if inf_zero:
        return QNAN[fmt], C.NV
    sp = x.sign ^ y.sign
    if x.kind == "inf" or y.kind == "inf":
        if z.kind == "inf" and z.sign != sp:
            return QNAN[fmt], C.NV
        return pack_inf(fmt, sp), 0
    if z.kind == "inf":
        return pack_inf(fmt, z.sign), 0
    p = x.mag * y.mag
    exact = (-p if sp else p) + _signed(z)
    zs = _exact_zero_sign([sp, z.sign], p == 0 and z.mag == 0, rm)
    return _finish(fmt, exact, zs, rm)


def add(fmt, x, y, rm):
    if x.kind == "nan" or y.kind == "nan":
        return _nan_result(fmt, x, y)
    if x.kind == "inf" and y.kind == "inf":
        if x.sign != y.sign:
            return QNAN[fmt], C.NV
        return pack_inf(fmt, x.sign), 0
    if x.kind == "inf" or y.kind == "inf":
        v = x if x.kind == "inf" else y
        return pack_inf(fmt, v.sign), 0
    exact = _signed(x) + _signed(y)
    zs = _exact_zero_sign([x.sign, y.sign], x.mag == 0 and y.mag == 0, rm)
    return _finish(fmt, exact, zs, rm)


def mul(fmt, x, y, rm):
    if x.kind == "nan" or y.kind == "nan":
        return _nan_result(fmt, x, y)
    s = x.sign ^ y.sign
    if (x.kind == "inf" and y.is_zero()) or (y.kind == "inf" and x.is_zero()):
        return QNAN[fmt], C.NV
    if x.kind == "inf" or y.kind == "inf":
        return pack_inf(fmt, s), 0
    p = x.mag * y.mag
    return _finish(fmt, -p if s else p, s, rm)


def div(fmt, x, y, rm):
    """x / y."""
    if x.kind == "nan" or y.kind == "nan":
        return _nan_result(fmt, x, y)
    s = x.sign ^ y.sign
    if x.kind == "inf" and y.kind == "inf":
        return QNAN[fmt], C.NV
    if x.is_zero() and y.is_zero():
        return QNAN[fmt], C.NV
    if x.kind == "inf":
        return pack_inf(fmt, s), 0
    if y.kind == "inf":
        eb, mb = GEOM[fmt]
        return s << (eb + mb), 0
    if y.is_zero():
        return pack_inf(fmt, s), C.DZ
    q = x.mag / y.mag
    return _finish(fmt, -q if s else q, s, rm)


def sqrt(fmt, x, rm):
    eb, mb = GEOM[fmt]
    if x.kind == "nan":
        return _nan_result(fmt, x)
    if x.is_zero():
        return x.sign << (eb + mb), 0
    if x.sign:
        return QNAN[fmt], C.NV
    if x.kind == "inf":
        return pack_inf(fmt, 0), 0
    # integer square root with enough extra bits; a non-zero remainder becomes a
    # sticky bit far below the rounding position
    k = 2 * (mb + 8) + 2 * max(0, -_ilog2(x.mag)) + 8
    scaled = x.mag * Fraction(4) ** k
    n = scaled.numerator // scaled.denominator
    r = isqrt(n)
    exact = (r * r == n) and (scaled.denominator == 1)
    val = Fraction(r, 1 << k) if exact else Fraction(2 * r + 1, 1 << (k + 1))
    bits, f = round_value(fmt, 0, val, rm)
    if not exact:
        f |= C.NX
    return bits, f


def to_int(fmt, x, signed, width, rm):
    """FP -> integer with saturation (NaN and positive overflow: largest; negative
    overflow: smallest, 0 for unsigned) and NV; NX on an inexact in-range result."""
    hi = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
    lo = -(1 << (width - 1)) if signed else 0
    if x.kind == "nan":
        return hi & ((1 << width) - 1), C.NV
    if x.kind == "inf":
        return (lo if x.sign else hi) & ((1 << width) - 1), C.NV
    n, inexact = _round_int(x.mag, x.sign, rm)
    v = -n if x.sign else n
    if v > hi:
        return hi & ((1 << width) - 1), C.NV
    if v < lo:
        return lo & ((1 << width) - 1), C.NV
    return v & ((1 << width) - 1), (C.NX if inexact else 0)


def from_int(fmt, value, rm):
    if value == 0:
        return 0, 0
    return round_value(fmt, 1 if value < 0 else 0, Fraction(abs(value)), rm)
