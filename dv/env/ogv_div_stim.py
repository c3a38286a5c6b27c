"""Operand groups of the DIV-class stream tests, built beat by beat.

Each destination beat of a DIV-class instruction is one pass (FP64, FP32) or
two (FP16, BF16) of the divide unit's lanes. A beat's elements are drawn by
the beat's class:

- ``iter``: every element iterates in every operation (finite normal
  operands with exponents near one, so that quotients and roots stay
  normal; positive radicands and dividends);
- ``special``: every element of the dividend / radicand group ``b`` is a
  zero, an infinity or a NaN, so that DIV, RDIV and SQRT all take the
  early exit of the divide and square root chapter's special-case tables
  (``0 / y``, ``inf / y``, ``x / 0``, ``x / inf``, NaN operands, roots of
  zeros, infinities and NaNs) and the beat does not iterate;
- ``mixed``: biased random operands (specials, subnormals, thresholds).

The element to lane and half mapping of a beat (the divide unit's lane
packing) is ``lane_half``; the tests use it to place iterating elements in
a chosen lane and half."""

from model import consts as C
from model.fpexact import GEOM

from .ogv_stim import pack, rand_fp

ELEM_W = {C.FP64: 64, C.FP32: 32, C.FP16: 16, C.BF16: 16}
BEAT_CLASSES = ("iter", "special", "mixed")


def elems_per_beat(g, fmt):
    return g.beat_bytes * 8 // ELEM_W[fmt]


def lane_half(fmt, e_in_beat):
    """(lane, half) of element e of a beat: the 64-bit lane word that holds
    it and the 32-bit half of that word (FP64: half 0)."""
    w = ELEM_W[fmt]
    bit = e_in_beat * w
    return bit // 64, 0 if w == 64 else (bit % 64) // 32


def normal_value(fmt, rng, spread=6, positive=False):
    """A finite normal operand with an exponent within spread of one."""
    w = ELEM_W[fmt]
    eb, mb = GEOM[fmt]
    bias = (1 << (eb - 1)) - 1
    e = bias + rng.randint(-spread, spread)
    sign = 0 if positive else rng.getrandbits(1)
    return (sign << (w - 1)) | (e << mb) | rng.getrandbits(mb)


def special_value(fmt, rng):
    """A zero, infinity, quiet or signaling NaN of either sign."""
    w = ELEM_W[fmt]
    eb, mb = GEOM[fmt]
    einf = ((1 << eb) - 1) << mb
    sign = rng.getrandbits(1) << (w - 1)
    return sign | rng.choice([0, einf, einf | (1 << (mb - 1)), einf | 1,
                              einf | (1 << (mb - 1)) | rng.getrandbits(mb - 1)])


def beat_operands(fmt, cls, n, rng):
    """(a elements, b elements) of one beat of class cls (n elements)."""
    if cls == "iter":
        return ([normal_value(fmt, rng, positive=True) for _ in range(n)],
                [normal_value(fmt, rng, positive=True) for _ in range(n)])
    if cls == "special":
        return ([normal_value(fmt, rng) for _ in range(n)],
                [special_value(fmt, rng) for _ in range(n)])
    if cls == "mixed":
        return ([rand_fp(fmt, rng, p_special=0.1, p_sub=0.1) for _ in range(n)],
                [rand_fp(fmt, rng, p_special=0.1, p_sub=0.1) for _ in range(n)])
    raise ValueError(f"unknown beat class {cls}")


def group_operands(g, fmt, classes, rng):
    """(a, b) element lists of a register group whose beats have the given
    classes (one per beat, in order)."""
    n = elems_per_beat(g, fmt)
    a, b = [], []
    for cls in classes:
        ea, eb_ = beat_operands(fmt, cls, n, rng)
        a += ea
        b += eb_
    return a, b


def group_bytes(vals, fmt):
    return pack(vals, ELEM_W[fmt])
