"""Exact-arithmetic fused multiply-add for any binary interchange-style format.

This is an implementation independent of Berkeley SoftFloat. Operand values are
turned into fractions.Fraction, the product and sum are formed exactly, and the
exact result is rounded once to the target format. The policy is the one the
lane specification fixes (it equals SoftFloat's RISC-V behaviour):

- tininess is detected after rounding (the exact value rounded to the target
  precision with an unbounded exponent is below the smallest normal);
- underflow is flagged when the result is tiny and inexact;
- every NaN result is the canonical positive quiet NaN;
- invalid is flagged for a signaling NaN operand, for infinity times zero
  (also when the addend is a quiet NaN), and for the sum of opposite
  infinities.

The lane's BF16 expected values use it for all rounding modes; the
cross-check in model_selfcheck.py compares it with SoftFloat for FP64, FP32
and FP16 and with ml-dtypes for BF16 round-to-nearest-even.
"""

from fractions import Fraction
from functools import lru_cache

FLAG_NX = 1
FLAG_UF = 2
FLAG_OF = 4
FLAG_DZ = 8
FLAG_NV = 16

RNE, RTZ, RDN, RUP, RMM = range(5)


@lru_cache(maxsize=None)
def pow2(e):
    """2**e as a Fraction (cached: the exponents of a format are few)."""
    return Fraction(1 << e) if e >= 0 else Fraction(1, 1 << -e)


class FpFormat:
    """Field widths of a binary floating-point format."""

    def __init__(self, name, exp_w, man_w):
        self.name = name
        self.exp_w = exp_w
        self.man_w = man_w
        self.width = 1 + exp_w + man_w
        self.bias = (1 << (exp_w - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.exp_max = (1 << exp_w) - 1
        self.man_mask = (1 << man_w) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.qnan = (self.exp_max << man_w) | (1 << (man_w - 1))
        self.inf = self.exp_max << man_w
        self.max_finite = ((self.exp_max - 1) << man_w) | self.man_mask
        self.min_normal = pow2(self.emin)

    def fields(self, bits):
        sign = (bits >> (self.width - 1)) & 1
        exp = (bits >> self.man_w) & self.exp_max
        man = bits & self.man_mask
        return sign, exp, man

    def is_nan(self, bits):
        _, e, m = self.fields(bits)
        return e == self.exp_max and m != 0

    def is_snan(self, bits):
        _, e, m = self.fields(bits)
        return e == self.exp_max and m != 0 and not (m >> (self.man_w - 1)) & 1

    def is_inf(self, bits):
        _, e, m = self.fields(bits)
        return e == self.exp_max and m == 0

    def is_zero(self, bits):
        _, e, m = self.fields(bits)
        return e == 0 and m == 0

    def value(self, bits):
        """Exact value of a finite operand as a Fraction (zero is unsigned)."""
        sign, exp, man = self.fields(bits)
        if exp == 0:
            mag = Fraction(man) * pow2(self.emin - self.man_w)
        else:
            sig = man | (1 << self.man_w)
            mag = Fraction(sig) * pow2(exp - self.bias - self.man_w)
        return -mag if sign else mag


FP64 = FpFormat("FP64", 11, 52)
FP32 = FpFormat("FP32", 8, 23)
FP16 = FpFormat("FP16", 5, 10)
BF16 = FpFormat("BF16", 8, 7)


def _floor_log2(x):
    """floor(log2(x)) for a positive Fraction."""
    e = x.numerator.bit_length() - x.denominator.bit_length()
    if pow2(e) > x:
        e -= 1
    elif pow2(e + 1) <= x:
        e += 1
    return e


def _round_int(mag, negative, rm):
    """Round a positive Fraction to an integer in mode rm; returns (n, inexact)."""
    n = mag.numerator // mag.denominator
    rem = mag - n
    if rem == 0:
        return n, False
    half = Fraction(1, 2)
    if rm == RNE:
        up = rem > half or (rem == half and (n & 1))
    elif rm == RMM:
        up = rem >= half
    elif rm == RTZ:
        up = False
    elif rm == RDN:
        up = negative
    else:  # RUP
        up = not negative
    return n + (1 if up else 0), True


def round_to_format(fmt, value, rm):
    """Round a nonzero exact Fraction to fmt; returns (bits, flags)."""
    negative = value < 0
    mag = -value if negative else value
    sign = fmt.sign_bit if negative else 0
    e = _floor_log2(mag)
    # Tininess after rounding: round at full precision, exponent unbounded.
    tiny = False
    if e < fmt.emin:
        n_unb, _ = _round_int(mag / pow2(e - fmt.man_w), negative, rm)
        unb = Fraction(n_unb) * pow2(e - fmt.man_w)
        tiny = unb < fmt.min_normal
    q_exp = max(e, fmt.emin) - fmt.man_w
    n, inexact = _round_int(mag / pow2(q_exp), negative, rm)
    flags = FLAG_NX if inexact else 0
    if tiny and inexact:
        flags |= FLAG_UF
    if n >> (fmt.man_w + 1):
        # Rounding carried into the next binade.
        n >>= 1
        q_exp += 1
    if n == 0:
        return sign, flags
    if n >> fmt.man_w:
        biased = q_exp + fmt.man_w + fmt.bias
    else:
        biased = 0  # subnormal (or zero, handled above)
    if biased >= fmt.exp_max:
        flags |= FLAG_OF | FLAG_NX
        to_inf = rm in (RNE, RMM) or (rm == RUP and not negative) or (rm == RDN and negative)
        return sign | (fmt.inf if to_inf else fmt.max_finite), flags
    return sign | (biased << fmt.man_w) | (n & fmt.man_mask), flags


def fma(fmt, a, b, c, rm, neg_prod=False, neg_add=False, no_add=False):
    """round((-1)^neg_prod * a * b + (-1)^neg_add * c) in fmt; returns (bits, flags).

    With no_add the addend is absent (c is ignored entirely, also when it is
    a signaling NaN).
    """
    if neg_prod:
        a ^= fmt.sign_bit
    if neg_add:
        c ^= fmt.sign_bit
    ops = (a, b) if no_add else (a, b, c)
    if any(fmt.is_snan(x) for x in ops):
        return fmt.qnan, FLAG_NV
    if fmt.is_nan(a) or fmt.is_nan(b):
        return fmt.qnan, 0
    sa = (a >> (fmt.width - 1)) & 1
    sb = (b >> (fmt.width - 1)) & 1
    sp = sa ^ sb
    a_inf, b_inf = fmt.is_inf(a), fmt.is_inf(b)
    a_zero, b_zero = fmt.is_zero(a), fmt.is_zero(b)
    if (a_inf and b_zero) or (b_inf and a_zero):
        return fmt.qnan, FLAG_NV
    if not no_add and fmt.is_nan(c):
        return fmt.qnan, 0
    sc = (c >> (fmt.width - 1)) & 1
    if a_inf or b_inf:
        if not no_add and fmt.is_inf(c) and sc != sp:
            return fmt.qnan, FLAG_NV
        return (fmt.sign_bit if sp else 0) | fmt.inf, 0
    if not no_add and fmt.is_inf(c):
        return c, 0
    prod = fmt.value(a) * fmt.value(b)
    if no_add:
        if prod == 0:
            return fmt.sign_bit if sp else 0, 0
        return round_to_format(fmt, prod, rm)
    total = prod + fmt.value(c)
    if total == 0:
        prod_zero = a_zero or b_zero
        if prod_zero and fmt.is_zero(c) and sp == sc:
            return fmt.sign_bit if sp else 0, 0
        return (fmt.sign_bit if rm == RDN else 0), 0
    return round_to_format(fmt, total, rm)
