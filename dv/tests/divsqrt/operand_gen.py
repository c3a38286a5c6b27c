"""Biased random operands of the divide lane, per format and operation.

Each draw picks a class: any bit pattern, values near one, special values
(zeros, infinities, quiet and signaling NaNs), subnormals, exponents near the
ends of the range, exact quotients (dividend = quotient x divisor with short
significands) and exact roots (radicand = root squared), and quotients near
the overflow and underflow thresholds.
"""

import random
from fractions import Fraction

import div_ref as ref
from model import consts as C
from model import fpexact as X


def encode(fmt, sign, mag):
    """Bits of sign x mag rounded to fmt (mag a positive Fraction)."""
    bits, _ = X.round_value(fmt, sign, mag, C.RNE)
    return bits


class OperandGen:
    def __init__(self, fmt, seed):
        self.fmt = fmt
        self.rng = random.Random(seed)
        self.eb, self.mb = X.GEOM[fmt]
        self.w = ref.ELEM_W[fmt]
        self.bias = (1 << (self.eb - 1)) - 1
        self.emax_field = (1 << self.eb) - 1

    def _sign(self):
        return self.rng.getrandbits(1)

    def special(self):
        e, mb = self.emax_field, self.mb
        s = self._sign() << (self.w - 1)
        return s | self.rng.choice([0, e << mb, (e << mb) | (1 << (mb - 1)),
                                    (e << mb) | (1 << (mb - 1)) | self.rng.getrandbits(mb - 1),
                                    (e << mb) | 1, (e << mb) | self.rng.randrange(1, 1 << (mb - 1))])

    def subnormal(self):
        return (self._sign() << (self.w - 1)) | self.rng.randrange(1, 1 << self.mb)

    def normal(self, elo=None, ehi=None):
        elo = 1 if elo is None else elo
        ehi = self.emax_field - 1 if ehi is None else ehi
        e = self.rng.randint(elo, ehi)
        return (self._sign() << (self.w - 1)) | (e << self.mb) | self.rng.getrandbits(self.mb)

    def near_one(self):
        return self.normal(self.bias - 3, self.bias + 3)

    def short_sig(self, bits):
        """A value with a significand of at most `bits` bits, exponent near one."""
        n = self.rng.getrandbits(bits) | 1
        return Fraction(n) * Fraction(2) ** self.rng.randint(-bits - 4, 4)

    def div_pair(self):
        r = self.rng.random()
        if r < 0.2:
            return self.rng.getrandbits(self.w), self.rng.getrandbits(self.w)
        if r < 0.45:
            return self.near_one(), self.near_one()
        if r < 0.55:
            a, b = self.special(), self.rng.choice([self.special(), self.near_one(),
                                                    self.subnormal()])
            return (a, b) if self.rng.random() < 0.5 else (b, a)
        if r < 0.65:
            a, b = self.subnormal(), self.rng.choice([self.subnormal(), self.near_one(),
                                                      self.normal()])
            return (a, b) if self.rng.random() < 0.5 else (b, a)
        if r < 0.8:  # exact quotient
            half = (self.mb + 1) // 2
            q, y = self.short_sig(half), self.short_sig(half)
            return (encode(self.fmt, self._sign(), q * y), encode(self.fmt, self._sign(), y))
        if r < 0.9:  # quotient near overflow: large over small
            return (self.normal(self.emax_field - 3, self.emax_field - 1),
                    self.rng.choice([self.normal(1, self.bias - 1), self.subnormal()]))
        # quotient near underflow: small over large
        return (self.rng.choice([self.normal(1, 3), self.subnormal()]),
                self.normal(self.bias, self.emax_field - 1))

    def sqrt_operand(self):
        r = self.rng.random()
        if r < 0.25:
            return self.rng.getrandbits(self.w)
        pos = ~(1 << (self.w - 1)) & ((1 << self.w) - 1)
        if r < 0.5:
            return self.normal() & pos
        if r < 0.6:
            return self.special()
        if r < 0.75:
            return self.subnormal() & pos if self.rng.random() < 0.9 else self.subnormal()
        if r < 0.9:  # exact root
            root = self.short_sig((self.mb + 1) // 2)
            root *= Fraction(2) ** self.rng.randint(-self.bias // 2, self.bias // 2)
            return encode(self.fmt, 0, root * root)
        return self.near_one() & pos


def make_gen(fmt, seed):
    return OperandGen(fmt, seed)
