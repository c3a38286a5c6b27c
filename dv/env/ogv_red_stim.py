"""Operand vectors for the reduction tests: random values with special
values and subnormals, sums that overflow, that land in the subnormal range,
that cancel (exactly and nearly), vectors with NaNs and infinities, small
integers (exact sums), a large value among small ones (the tree and the
ordered sums round differently), and signed zeros. Each generator returns n bit patterns of
format fmt; the seed generators return one pattern of the seed's format."""

from model import consts as C
from model.fpexact import GEOM

from .ogv_stim import rand_fp, specials

KINDS = ("random", "overflow", "subnormal", "cancel", "near_cancel", "nan_inf", "ints",
         "big_small", "zeros")


def _parts(fmt):
    eb, mb = GEOM[fmt]
    w = C.FMT_WIDTH[fmt]
    return eb, mb, w, (1 << (eb - 1)) - 1


def make(fmt, bits_sign, exp, man):
    eb, mb, w, _ = _parts(fmt)
    return (bits_sign << (w - 1)) | (exp << mb) | (man & ((1 << mb) - 1))


def vector(kind, fmt, n, rng):
    eb, mb, w, bias = _parts(fmt)
    emax = (1 << eb) - 2
    out = []
    if kind == "random":
        out = [rand_fp(fmt, rng) for _ in range(n)]
    elif kind == "overflow":
        # large values of one sign (the sign drawn once), a few of the other
        s = rng.getrandbits(1)
        for _ in range(n):
            sign = s if rng.random() < 0.9 else s ^ 1
            out.append(make(fmt, sign, emax - rng.randint(0, 2), rng.getrandbits(mb)))
    elif kind == "subnormal":
        # subnormals and the smallest normals of both signs: sums in and out of
        # the subnormal range (exact: an add of such values never rounds)
        for _ in range(n):
            sign = rng.getrandbits(1)
            if rng.random() < 0.7:
                out.append(make(fmt, sign, 0, rng.randrange(1, 1 << mb)))
            else:
                out.append(make(fmt, sign, rng.randint(1, 2), rng.getrandbits(mb)))
    elif kind == "cancel":
        # x and -x at the element distances the tree and the ordered sum
        # pair (i and i + 1, i and i + n/2): partial sums of exact zeros
        half = [rand_fp(fmt, rng, p_special=0, p_sub=0.1) for _ in range((n + 1) // 2)]
        if rng.random() < 0.5:
            out = [v ^ (s << (w - 1)) for v in half for s in (0, 1)][:n]
        else:
            out = (half + [v ^ (1 << (w - 1)) for v in half])[:n]
    elif kind == "near_cancel":
        # values one or a few ulps apart with opposite signs: massive cancellation
        e = rng.randint(bias - 4, bias + 4)
        base = rng.getrandbits(mb)
        for i in range(n):
            m = (base + rng.randint(-3, 3)) % (1 << mb)
            out.append(make(fmt, i & 1, e + rng.choice((0, 0, 0, -1)), m))
    elif kind == "nan_inf":
        sp = specials(fmt)
        picks = sp[2:7]  # +inf, -inf, quiet NaN, signaling NaN, -signaling NaN
        out = [rand_fp(fmt, rng, p_special=0, p_sub=0.05) for _ in range(n)]
        for _ in range(rng.randint(1, 3)):
            out[rng.randrange(n)] = rng.choice(picks)
    elif kind == "ints":
        for _ in range(n):
            v = rng.randint(-8, 8)
            out.append(_int_bits(fmt, v))
    elif kind == "zeros":
        # +0 and -0 (the sign of an exact zero sum; -0 below +0), a few ones
        for _ in range(n):
            r = rng.random()
            out.append(rng.choice((0, 1 << (w - 1))) if r < 0.9 else _int_bits(fmt, 1))
    elif kind == "big_small":
        out = [make(fmt, 0, bias, rng.getrandbits(mb)) for _ in range(n)]
        out[rng.randrange(n)] = make(fmt, rng.getrandbits(1), min(emax, bias + mb + 1),
                                     rng.getrandbits(mb))
    else:
        raise ValueError(kind)
    return out


def _int_bits(fmt, v):
    """Small integer v as bits of fmt (exact)."""
    eb, mb, w, bias = _parts(fmt)
    if v == 0:
        return 0
    s, a = (1, -v) if v < 0 else (0, v)
    e = a.bit_length() - 1
    man = (a << mb >> e) & ((1 << mb) - 1)
    return make(fmt, s, bias + e, man)


def seed(kind, fmt, rng):
    """A seed of format fmt for a vector of kind."""
    eb, mb, w, bias = _parts(fmt)
    if kind == "overflow":
        return make(fmt, rng.getrandbits(1), (1 << eb) - 2, rng.getrandbits(mb))
    if kind == "subnormal":
        return make(fmt, rng.getrandbits(1), 0, rng.getrandbits(mb))
    if kind == "zeros":
        return rng.choice((0, 1 << (w - 1)))
    if kind in ("cancel", "ints"):
        return rng.choice((0, 1 << (w - 1), _int_bits(fmt, rng.randint(-4, 4))))
    if kind == "nan_inf" and rng.random() < 0.3:
        return rng.choice(specials(fmt)[2:7])
    return rand_fp(fmt, rng)
