"""Biased random operand triples for one floating-point format.

Each triple is drawn from one scenario, so that the stream covers special
values and exponent boundaries much more often than uniform bits would:
special operands (zeros, infinities, quiet and signaling NaNs), subnormal
operands, products at the subnormal and overflow boundaries, addends that
align closely with the product (cancellation), at any gap up to twice the
significand width, or far from it (beyond the significand width, both
directions), exact and near cancellation, and uniform bits. Significands
favour all-ones, all-zeros and single-bit patterns, which exercise rounding
carries and sticky bits.

The widening streams (WideningGen) draw 16-bit a and b and an FP32 addend c.
"""

import random

import exact_fma as xf
import lane_ref as ref

SCENARIOS = (
    ("uniform", 10),
    ("normal", 10),
    ("special", 10),
    ("subnormal", 10),
    ("close", 12),
    ("cancel", 8),
    ("far", 10),
    ("gap", 10),
    ("tiny", 14),
    ("huge", 10),
    ("zero_result", 4),
)


class OperandGen:
    """Random operand triples (raw bits) of format fmt from a seeded generator."""

    def __init__(self, fmt, seed):
        self.fmt = fmt
        self.rng = random.Random(seed)
        self._names = [s for s, _ in SCENARIOS]
        self._weights = [w for _, w in SCENARIOS]

    # -- fields ------------------------------------------------------------
    def _man(self):
        f, r = self.fmt, self.rng
        k = r.randrange(8)
        if k == 0:
            return 0
        if k == 1:
            return f.man_mask
        if k == 2:
            return 1 << r.randrange(f.man_w)
        if k == 3:
            return f.man_mask ^ (1 << r.randrange(f.man_w))
        if k == 4:
            # a run of ones at the bottom or the top
            n = r.randrange(1, f.man_w + 1)
            return ((1 << n) - 1) << (0 if r.random() < 0.5 else f.man_w - n)
        return r.getrandbits(f.man_w)

    def _sign(self):
        return self.rng.getrandbits(1) << (self.fmt.width - 1)

    def _pack(self, sign, biased, man):
        f = self.fmt
        return sign | (biased << f.man_w) | (man & f.man_mask)

    def _normal(self, biased=None):
        f = self.fmt
        if biased is None:
            biased = self.rng.randrange(1, f.exp_max)
        biased = min(max(biased, 1), f.exp_max - 1)
        return self._pack(self._sign(), biased, self._man())

    def _subnormal(self):
        man = self._man() or 1
        return self._pack(self._sign(), 0, man)

    def _special(self):
        f, r = self.fmt, self.rng
        k = r.randrange(7)
        if k == 0:
            return self._sign()  # signed zero
        if k == 1:
            return self._sign() | f.inf
        if k == 2:  # quiet NaN, random payload and sign
            return self._sign() | f.qnan | r.getrandbits(f.man_w - 1)
        if k == 3:  # signaling NaN
            return self._sign() | f.inf | (r.getrandbits(f.man_w - 1) or 1)
        if k == 4:
            return self._sign() | f.max_finite
        if k == 5:
            return self._sign() | (1 << f.man_w)  # smallest normal
        return self._sign() | r.choice((1, f.man_mask))  # smallest, largest subnormal

    def _boundary(self):
        """Operand with an exponent at a range boundary."""
        f, r = self.fmt, self.rng
        return self._normal(r.choice((1, 2, f.exp_max - 2, f.exp_max - 1, f.bias)))

    def _any(self):
        k = self.rng.randrange(10)
        if k < 5:
            return self._normal()
        if k < 7:
            return self._boundary()
        if k < 8:
            return self._subnormal()
        return self._special()

    def _prod_exp(self, a, b):
        """Unbiased exponent of the exact product of two finite nonzero operands."""
        v = abs(self.fmt.value(a) * self.fmt.value(b))
        return xf._floor_log2(v)

    def _pair_for_product(self, target):
        """Normal a, b whose product has unbiased exponent target or target + 1."""
        f, r = self.fmt, self.rng
        total = target + 2 * f.bias  # ea + eb (biased)
        lo = max(1, total - (f.exp_max - 1))
        hi = min(f.exp_max - 1, total - 1)
        ea = r.randrange(lo, hi + 1) if lo <= hi else min(max(total // 2, 1), f.exp_max - 1)
        return self._normal(ea), self._normal(total - ea)

    def _with_exp(self, exp):
        """Operand with unbiased exponent exp (subnormal or clamped at the ends)."""
        f = self.fmt
        biased = exp + f.bias
        if biased < 1:
            shift = 1 - biased
            if shift > f.man_w:
                return self._sign() | 1
            man = (1 << (f.man_w - shift)) | (self.rng.getrandbits(f.man_w) >> shift)
            return self._pack(self._sign(), 0, man)
        return self._normal(biased)

    # -- scenarios ---------------------------------------------------------
    def triple(self):
        """One (a, b, c) triple and its scenario name."""
        f, r = self.fmt, self.rng
        s = r.choices(self._names, self._weights)[0]
        if s == "uniform":
            a, b, c = (r.getrandbits(f.width) for _ in range(3))
        elif s == "normal":
            a, b, c = self._normal(), self._normal(), self._normal()
        elif s == "special":
            ops = [self._any(), self._any(), self._any()]
            ops[r.randrange(3)] = self._special()
            a, b, c = ops
        elif s == "subnormal":
            ops = [self._any(), self._any(), self._any()]
            for i in r.sample(range(3), r.randrange(1, 3)):
                ops[i] = self._subnormal()
            a, b, c = ops
        elif s in ("close", "far", "gap", "cancel", "zero_result"):
            a, b = self._pair_for_product(r.randrange(f.emin, f.emax + 1))
            pe = self._prod_exp(a, b)
            if s == "close":
                c = self._with_exp(pe + r.randrange(-3, 4))
            elif s == "far":
                gap = r.randrange(f.man_w + 2, 3 * f.man_w + 8)
                c = self._with_exp(pe + (gap if r.random() < 0.5 else -gap))
            elif s == "gap":
                # every gap up to twice the significand width, both directions
                # (the aligner's shift-limit boundaries lie in this range)
                gap = r.randrange(0, 2 * f.man_w + 8)
                c = self._with_exp(pe + (gap if r.random() < 0.5 else -gap))
            elif s == "cancel":
                # c = the product rounded (exactly -a*b when the product is
                # representable), possibly one unit in the last place off.
                rb, _ = xf.fma(f, a, b, 0, xf.RTZ, no_add=True)
                c = rb ^ f.sign_bit
                if not f.is_inf(rb) and r.random() < 0.5:
                    c = (c + r.choice((-1, 1))) & ((1 << f.width) - 1)
            else:
                # a zero product with a zero addend of random sign, or exact x - x
                a = self._sign() if r.random() < 0.5 else a
                c = self._sign()
        elif s == "tiny":
            # product around the smallest normal, addend zero, tiny or near it
            a, b = self._pair_for_product(f.emin + r.randrange(-f.man_w - 3, 3))
            k = r.randrange(4)
            if k == 0:
                c = self._sign()
            elif k == 1:
                c = self._subnormal()
            elif k == 2:
                c = self._sign() | (1 << f.man_w)
            else:
                c = self._with_exp(f.emin + r.randrange(-3, 2))
        else:  # huge: product around the largest finite value
            a, b = self._pair_for_product(f.emax + r.randrange(-2, 2))
            k = r.randrange(3)
            if k == 0:
                c = self._sign() | f.max_finite
            elif k == 1:
                c = self._normal(f.exp_max - 1 - r.randrange(3))
            else:
                c = self._any()
        if r.random() < 0.5:
            a, b = b, a
        return a, b, c, s


# Scenarios of the widening streams: 16-bit a and b, FP32 addend c.
WIDEN_SCENARIOS = (
    ("uniform", 8),
    ("normal", 8),
    ("special", 8),
    ("c_special", 8),
    ("subnormal", 10),
    ("close", 12),
    ("cancel", 10),
    ("far", 10),
    ("gap", 10),
    ("tiny", 10),
    ("huge", 10),
    ("zero_result", 4),
)


class WideningGen:
    """Random (a, b, c) of the widening forms: a and b of the 16-bit source
    format src, c an FP32 addend. The addend is placed relative to the exact
    product of a and b (close for cancellation, at every gap up to twice the
    FP32 significand width and beyond it, exactly or nearly cancelling it),
    or is an FP32 special value (zeros, infinities, quiet and signaling NaNs,
    subnormals, the largest finite value), which a 16-bit addend could not
    be. One generator (seed) drives both the source and the addend fields.
    """

    def __init__(self, src, seed):
        self.src = OperandGen(src, seed)
        self.acc = OperandGen(xf.FP32, 0)
        self.acc.rng = self.src.rng  # one stream
        self.rng = self.src.rng
        self._names = [s for s, _ in WIDEN_SCENARIOS]
        self._weights = [w for _, w in WIDEN_SCENARIOS]
        # Unbiased exponents of the exact products of two finite nonzero sources.
        self.pmin = 2 * (src.emin - src.man_w)
        self.pmax = 2 * src.emax + 1

    def _pair(self, target):
        """Normal a, b with a product exponent near target (clamped to the
        product range of normal sources)."""
        s = self.src
        target = min(max(target, 2 * s.fmt.emin), 2 * s.fmt.emax)
        return s._pair_for_product(target)

    def _prod(self, a, b):
        f = self.src.fmt
        return f.value(a) * f.value(b)

    def _c_near(self, exp):
        return self.acc._with_exp(min(exp, xf.FP32.emax))

    def _c_cancel(self, a, b):
        """-(a*b) in FP32 (exact when representable), maybe a few ulps off."""
        r = self.rng
        p = self._prod(a, b)
        if p == 0:
            return self.acc._sign()
        bits, _ = xf.round_to_format(xf.FP32, p, xf.RTZ)
        c = bits ^ xf.FP32.sign_bit
        k = r.randrange(4)
        if k == 1:
            c = c + r.choice((-1, 1))
        elif k == 2:
            c = c + r.choice((-1, 1)) * r.randrange(2, 1 << r.randrange(2, 12))
        elif k == 3:
            c ^= r.getrandbits(r.randrange(1, 12))  # low significand bits
        c &= (1 << xf.FP32.width) - 1
        if xf.FP32.is_nan(c):  # stepped off the end of the finite range
            c = bits ^ xf.FP32.sign_bit
        return c

    def triple(self):
        """One (a, b, c) triple and its scenario name."""
        s, acc, r = self.src, self.acc, self.rng
        f = s.fmt
        name = r.choices(self._names, self._weights)[0]
        if name == "uniform":
            a, b, c = r.getrandbits(f.width), r.getrandbits(f.width), r.getrandbits(32)
        elif name == "normal":
            a, b, c = s._normal(), s._normal(), acc._normal()
        elif name == "special":
            ops = [s._any(), s._any(), acc._any()]
            k = r.randrange(3)
            ops[k] = acc._special() if k == 2 else s._special()
            a, b, c = ops
        elif name == "c_special":
            # FP32 special addend with finite, infinite, zero or NaN sources
            a = s._any() if r.random() < 0.7 else s._special()
            b = s._any()
            c = acc._special()
        elif name == "subnormal":
            k = r.randrange(4)
            a = s._subnormal() if k in (0, 2) else s._any()
            b = s._subnormal() if k == 2 else s._any()
            c = acc._subnormal() if k in (1, 3) else acc._any()
        elif name in ("close", "far", "gap", "cancel", "zero_result"):
            a, b = self._pair(r.randrange(self.pmin, self.pmax + 1))
            if name != "cancel" and r.random() < 0.15:
                a = s._subnormal()
            p = self._prod(a, b)
            pe = xf._floor_log2(abs(p))
            m = xf.FP32.man_w
            if name == "close":
                c = self._c_near(pe + r.randrange(-3, 4))
            elif name == "far":
                gap = r.randrange(m + 2, 3 * m + 8)
                c = self._c_near(pe + (gap if r.random() < 0.5 else -gap))
            elif name == "gap":
                gap = r.randrange(0, 2 * m + 8)
                c = self._c_near(pe + (gap if r.random() < 0.5 else -gap))
            elif name == "cancel":
                c = self._c_cancel(a, b)
            else:
                if r.random() < 0.5:
                    a = s._sign()
                    c = acc._sign()
                else:
                    # exact x - x (every product of two FP16 or two BF16
                    # values is exact in FP32 when it lies in its range)
                    bits, _ = xf.round_to_format(xf.FP32, p, xf.RTZ)
                    c = bits ^ xf.FP32.sign_bit
        elif name == "tiny":
            # FP32 results near the smallest normal: products there (BF16
            # sources reach it) or tiny FP32 addends with small products
            e32 = xf.FP32.emin
            a, b = self._pair(e32 + r.randrange(-xf.FP32.man_w - 3, 3))
            k = r.randrange(5)
            if k == 0:
                c = acc._sign()
            elif k == 1:
                c = acc._subnormal()
            elif k == 2:
                c = acc._sign() | (1 << xf.FP32.man_w)
            elif k == 3:
                c = acc._with_exp(e32 + r.randrange(-3, 2))
            else:
                c = self._c_cancel(a, b)
        else:  # huge: products and addends near the FP32 overflow boundary
            a, b = self._pair(xf.FP32.emax + r.randrange(-2, 2))
            k = r.randrange(4)
            if k == 0:
                c = acc._sign() | xf.FP32.max_finite
            elif k == 1:
                c = acc._normal(xf.FP32.exp_max - 1 - r.randrange(3))
            elif k == 2:
                c = self._c_cancel(a, b)
            else:
                c = acc._any()
        if r.random() < 0.5:
            a, b = b, a
        return a, b, c, name


def make_gen(label, seed):
    """Operand generator of a test-stream format label (see lane_ref.LABELS)."""
    if label in ("W_FP16", "W_BF16"):
        return WideningGen(ref.LABEL_SRC[label], seed)
    return OperandGen(ref.LABEL_SRC[label], seed)
