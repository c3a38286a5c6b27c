"""Self-test of the FP8 part of the reference model (fp8.py): hand-checked FDOT4
and conversion values from the programming model's special-case table and the
misc and convert pipe chapter, FDOT4 with one or two live products against
softfloatpy's FP32 fma, widening and round-to-nearest narrowing against
ml-dtypes, and directed-mode narrowing against a neighbour search over the
FP8 values.

Run: python -m pytest dv/model/test_fp8.py
"""

import bisect
import random
import struct
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from . import consts as C
from . import fparith as F
from . import fpexact as X
from . import fp8 as P

E4M3, E5M2 = P.E4M3, P.E5M2
QNAN32, INF32, NINF32, FLT_MAX = 0x7FC00000, 0x7F800000, 0xFF800000, 0x7F7FFFFF
ONE32 = 0x3F800000


def f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def dot(a, b, c, fa, fb, rm):
    return P.fdot4_ref(a, b, c, fa, fb, rm)


# ------------------------------------------------------------------ decode
def test_decode_limits():
    assert P.decode(0x7E, E4M3).mag == 448 and P.decode(0x7E, E4M3).kind == "fin"
    assert P.decode(0xFE, E4M3).sign == 1
    assert P.decode(0x7F, E4M3).kind == "nan" and not P.decode(0x7F, E4M3).snan
    assert P.decode(0xFF, E4M3).kind == "nan"
    assert P.decode(0x78, E4M3).mag == 256        # S.1111.000 is finite in E4M3
    assert P.decode(0x01, E4M3).mag == Fraction(1, 512)
    assert P.decode(0x07, E4M3).mag == Fraction(7, 512)
    assert P.decode(0x08, E4M3).mag == Fraction(1, 64)
    assert P.decode(0x7B, E5M2).mag == 57344
    assert P.decode(0x7C, E5M2).kind == "inf" and P.decode(0xFC, E5M2).sign == 1
    assert P.decode(0x7D, E5M2).kind == "nan" and P.decode(0x7D, E5M2).snan
    assert P.decode(0x7E, E5M2).kind == "nan" and not P.decode(0x7E, E5M2).snan
    assert P.decode(0x7F, E5M2).kind == "nan" and not P.decode(0x7F, E5M2).snan
    assert P.decode(0x01, E5M2).mag == Fraction(1, 1 << 16)
    assert P.decode(0x80, E5M2).sign == 1 and P.decode(0x80, E5M2).mag == 0


@pytest.mark.parametrize("fmt", [E4M3, E5M2])
def test_decode_matches_ml_dtypes(fmt):
    for byte in range(256):
        v = P.decode8(byte, fmt)
        m = P.ml_value(byte, fmt)
        if v.kind == "nan":
            assert m != m, byte
        elif v.kind == "inf":
            assert m == (-np.inf if v.sign else np.inf), byte
        else:
            assert Fraction(abs(m)) == v.mag and bool(np.signbit(m)) == bool(v.sign), byte


# ------------------------------------------------------------------ FDOT4
def test_fdot4_limits_and_subnormal_products():
    z = [0, 0, 0]
    # 448 x 448 = 200,704 = 0x48440000; 57,344^2 = 3,288,334,336 = 0x4F440000
    assert dot([0x7E] + z, [0x7E] + z, 0, E4M3, E4M3, C.RNE) == (0x48440000, 0)
    assert dot([0x7B] + z, [0x7B] + z, 0, E5M2, E5M2, C.RNE) == (0x4F440000, 0)
    # 448 x -57,344 = -25,690,112 = 0xCBC40000 (exact in FP32: 7 x 7 x 2^19)
    assert dot([0x7E] + z, [0xFB] + z, 0, E4M3, E5M2, C.RTZ) == (0xCBC40000, 0)
    # smallest subnormal products: 2^-18 (E4M3^2), 2^-25 (mixed), 2^-32 (E5M2^2)
    assert dot([1] + z, [1] + z, 0, E4M3, E4M3, C.RNE) == (0x36800000, 0)
    assert dot([1] + z, [1] + z, 0, E4M3, E5M2, C.RNE) == (0x33000000, 0)
    assert dot([1] + z, [1] + z, 0, E5M2, E5M2, C.RNE) == (0x2F800000, 0)
    # four subnormal E4M3 products 7/512 x 7/512 = 49 x 2^-18 each: 196 x 2^-18 = 1.53125 x 2^-11
    assert dot([7] * 4, [7] * 4, 0, E4M3, E4M3, C.RNE) == (0x3A440000, 0)
    # a subnormal product next to a large one: 448^2 + 2^-18, inexact in FP32
    assert dot([0x7E, 1, 0, 0], [0x7E, 1, 0, 0], 0, E4M3, E4M3, C.RNE) == (0x48440000, C.NX)
    assert dot([0x7E, 1, 0, 0], [0x7E, 1, 0, 0], 0, E4M3, E4M3, C.RUP) == (0x48440001, C.NX)


def test_fdot4_cancellation_single_rounding():
    # products 2^-24, 2^-32, B, -B (B = 57,344^2) and c = 1.0: the exact sum
    # 1 + 2^-24 + 2^-32 is above the halfway point, so RNE gives 1 + 2^-23.
    a = [0x0C, 0x01, 0x7B, 0xFB]
    b = [0x0C, 0x01, 0x7B, 0x7B]
    assert dot(a, b, ONE32, E5M2, E5M2, C.RNE) == (0x3F800001, C.NX)
    assert dot(a, b, ONE32, E5M2, E5M2, C.RUP) == (0x3F800001, C.NX)
    assert dot(a, b, ONE32, E5M2, E5M2, C.RTZ) == (ONE32, C.NX)
    assert dot(a, b, ONE32, E5M2, E5M2, C.RDN) == (ONE32, C.NX)
    # sequential FP32 sums (c first, or the products first) give other results
    p = [P.ml_value(x, E5M2) * P.ml_value(y, E5M2) for x, y in zip(a, b)]
    s = np.float32(f32(ONE32))
    for v in p:
        s = np.float32(s + np.float32(v))
    t = np.float32(0)
    for v in p:
        t = np.float32(t + np.float32(v))
    t = np.float32(t + np.float32(f32(ONE32)))
    exact = np.uint32(0x3F800001).view(np.float32)
    assert s != exact and t != exact
    # products that cancel exactly leave the addend, also a subnormal one (no UF)
    assert dot([0x38, 0xB8, 0, 0], [0x40, 0x40, 0, 0], 1, E4M3, E4M3, C.RNE) == (1, 0)
    assert dot([0x38, 0xB8, 0, 0], [0x40, 0x40, 0, 0], 0x80000001, E4M3, E4M3,
               C.RUP) == (0x80000001, 0)
    # the addend cancels the products: +0, -0 in RDN
    for rm in range(5):
        want = 0x80000000 if rm == C.RDN else 0
        assert dot([0x38, 0, 0, 0], [0x38, 0, 0, 0], 0xBF800000, E4M3, E4M3, rm) == (want, 0)
        assert dot([0x38, 0xB8, 0, 0], [0x38, 0x38, 0, 0], 0, E4M3, E4M3, rm) == (want, 0)


def test_fdot4_signed_zeros():
    pz, nz = 0x00, 0x80
    for rm in range(5):
        # every term -0: -0 in every mode
        assert dot([nz] * 4, [pz] * 4, 0x80000000, E4M3, E5M2, rm) == (0x80000000, 0)
        # every term +0 (-0 x -0 is +0): +0 in every mode
        assert dot([nz] * 4, [nz] * 4, 0, E4M3, E4M3, rm) == (0, 0)
        # mixed zero signs: +0, -0 in RDN
        want = 0x80000000 if rm == C.RDN else 0
        assert dot([pz] * 4, [pz] * 4, 0x80000000, E5M2, E5M2, rm) == (want, 0)
        assert dot([nz, pz, pz, pz], [pz] * 4, 0, E4M3, E4M3, rm) == (want, 0)
        # zero products and a non-zero addend: the addend exactly
        assert dot([nz] * 4, [pz] * 4, 0x00000001, E4M3, E4M3, rm) == (1, 0)


def test_fdot4_special_cases():
    one4, one5 = 0x38, 0x3C
    inf5, ninf5, snan5, qnan5, nan4 = 0x7C, 0xFC, 0x7D, 0x7E, 0x7F
    o4 = [one4] * 4
    # an E4M3 NaN is quiet: no NV; an E5M2 signaling NaN or a signaling addend: NV
    assert dot([nan4, one4, 0, 0], o4, ONE32, E4M3, E4M3, C.RNE) == (QNAN32, 0)
    assert dot([0xFF, 0, 0, 0], o4, ONE32, E4M3, E4M3, C.RNE) == (QNAN32, 0)
    assert dot([snan5, 0, 0, 0], o4, ONE32, E5M2, E4M3, C.RNE) == (QNAN32, C.NV)
    assert dot([qnan5, 0, 0, 0], o4, ONE32, E5M2, E4M3, C.RNE) == (QNAN32, 0)
    assert dot(o4, o4, 0x7FA00000, E4M3, E4M3, C.RNE) == (QNAN32, C.NV)
    assert dot(o4, o4, 0xFFC00001, E4M3, E4M3, C.RNE) == (QNAN32, 0)
    # inf x 0: NV, also beside a quiet NaN
    assert dot([inf5, 0, 0, 0], [0, 0, 0, 0], ONE32, E5M2, E4M3, C.RNE) == (QNAN32, C.NV)
    assert dot([0, 0, 0, 0], [ninf5, 0, 0, 0], ONE32, E4M3, E5M2, C.RNE) == (QNAN32, C.NV)
    assert dot([inf5, nan4, 0, 0], [0, one4, 0, 0], ONE32, E5M2, E4M3, C.RNE)[0] == QNAN32
    assert dot([inf5, 0, 0, 0], [0x80, qnan5, 0, 0], ONE32, E5M2, E5M2,
               C.RNE) == (QNAN32, C.NV)
    assert dot([inf5, 0, 0, 0], [0, 0, 0, 0], QNAN32, E5M2, E4M3, C.RNE) == (QNAN32, C.NV)
    # inf - inf among the products, and against the addend: NV
    assert dot([inf5, inf5, 0, 0], [one5, 0xBC, 0, 0], 0, E5M2, E5M2, C.RNE) == (QNAN32, C.NV)
    assert dot([inf5, 0, 0, 0], [one4, 0, 0, 0], NINF32, E5M2, E4M3, C.RNE) == (QNAN32, C.NV)
    assert dot([inf5, 0, 0, 0], [0x38, 0, 0, 0], NINF32, E5M2, E4M3, C.RNE) == (QNAN32, C.NV)
    # infinite terms of one sign: that infinity, no flags (finite terms ignored)
    assert dot([inf5, ninf5, 0x7B, 0], [0xBC, one5, 0x7B, 0], NINF32, E5M2, E5M2,
               C.RUP) == (NINF32, 0)
    assert dot([0x7E, 0, 0, 0], [inf5, 0, 0, 0], FLT_MAX, E4M3, E5M2, C.RTZ) == (INF32, 0)
    assert dot(o4, o4, INF32, E4M3, E4M3, C.RDN) == (INF32, 0)
    # a NaN with inf - inf elsewhere raises NV (a row below applies)
    assert dot([inf5, inf5, qnan5, 0], [one5, 0xBC, one5, 0], 0, E5M2, E5M2,
               C.RNE) == (QNAN32, C.NV)


def test_fdot4_overflow_and_flags():
    big = [0x7B] * 4  # four products of 57,344^2 = 2^33.6 in total
    for rm, want in [(C.RNE, (FLT_MAX, C.NX)), (C.RTZ, (FLT_MAX, C.NX)),
                     (C.RDN, (FLT_MAX, C.NX)), (C.RUP, (INF32, C.OF | C.NX)),
                     (C.RMM, (FLT_MAX, C.NX))]:
        assert dot(big, big, FLT_MAX, E5M2, E5M2, rm) == want, rm
    # negative side: -FLT_MAX minus the products, RDN overflows to -inf
    assert dot(big, [0xFB] * 4, FLT_MAX | 1 << 31, E5M2, E5M2, C.RDN) == (NINF32, C.OF | C.NX)
    assert dot(big, [0xFB] * 4, FLT_MAX | 1 << 31, E5M2, E5M2, C.RUP) == (
        FLT_MAX | 1 << 31, C.NX)
    # FDOT4 never raises UF or DZ (random check below too)


def _widen32(byte, fmt):
    return P.fp8_to(byte, fmt, C.T_FP32)[0]


def _finite_bytes(fmt):
    return [x for x in range(256) if P.decode(x, fmt).kind == "fin"]


@pytest.mark.parametrize("fa,fb", [(E4M3, E4M3), (E4M3, E5M2), (E5M2, E4M3), (E5M2, E5M2)])
def test_fdot4_against_softfloat_fma(fa, fb):
    """One live product: FDOT4 = FP32 fma of the exactly widened operands;
    two live products: = fma(a1, b1, p0) with p0 exact in FP32 and c = 0
    (non-zero results only, where the zero-sign rules of the two differ)."""
    rng = random.Random(0xF8 + 4 * fa + fb)
    fin_a = _finite_bytes(fa)
    fin_b = _finite_bytes(fb)
    specials32 = [0, 0x80000000, INF32, NINF32, QNAN32, 1, 0x807FFFFF, FLT_MAX, ONE32,
                  0x0B800000, 0x2F800000, 0x33800000]
    for _ in range(3000):
        rm = rng.randrange(5)
        xa = rng.choice(fin_a) if rng.random() < 0.9 else rng.randrange(256)
        xb = rng.choice(fin_b) if rng.random() < 0.9 else rng.randrange(256)
        va, vb = P.decode(xa, fa), P.decode(xb, fb)
        if va.kind == "nan" or vb.kind == "nan":
            continue
        if rng.random() < 0.3:
            c = rng.choice(specials32)
        elif rng.random() < 0.5:
            c = (rng.getrandbits(1) << 31) | (rng.randint(127 - 40, 127 + 40) << 23) \
                | rng.getrandbits(23)
        else:
            c = rng.getrandbits(32)
        pos = rng.randrange(4)
        a = [0] * 4
        b = [0] * 4
        a[pos], b[pos] = xa, xb
        got = dot(a, b, c, fa, fb, rm)
        want = F.fma3(C.FP32, _widen32(xa, fa), _widen32(xb, fb), c, rm)
        if got[0] & 0x7FFFFFFF or want[0] & 0x7FFFFFFF:
            assert got == want, (hex(xa), hex(xb), hex(c), rm, got, want)
        assert not got[1] & (C.UF | C.DZ)
        # two live products, c = 0
        ya, yb = rng.choice(fin_a), rng.choice(fin_b)
        a2 = [xa, ya, 0, 0]
        b2 = [xb, yb, 0, 0]
        if va.kind != "fin" or vb.kind != "fin":
            continue
        p0 = F.fma3(C.FP32, _widen32(xa, fa), _widen32(xb, fb), 0, C.RNE)
        assert p0[1] == 0  # an FP8 product is exact in FP32
        got = dot(a2, b2, 0, fa, fb, rm)
        want = F.fma3(C.FP32, _widen32(ya, fa), _widen32(yb, fb), p0[0], rm)
        if got[0] & 0x7FFFFFFF:
            assert got == want, (a2, b2, rm, got, want)
        assert not got[1] & (C.UF | C.DZ)


@pytest.mark.parametrize("fa,fb", [(E4M3, E5M2), (E5M2, E5M2)])
def test_fdot4_exact_sum_random(fa, fb):
    """Four random products and an addend: the result is the exact sum rounded
    once (checked by bracketing the exact sum between the result and its FP32
    neighbours) and never raises UF or DZ."""
    rng = random.Random(77 + fa)
    fin_a, fin_b = _finite_bytes(fa), _finite_bytes(fb)
    for _ in range(3000):
        a = [rng.choice(fin_a) for _ in range(4)]
        b = [rng.choice(fin_b) for _ in range(4)]
        c = (rng.getrandbits(1) << 31) | (rng.randint(60, 160) << 23) | rng.getrandbits(23)
        rm = rng.randrange(5)
        bits, flags = dot(a, b, c, fa, fb, rm)
        exact = sum((-1 if (P.decode(x, fa).sign ^ P.decode(y, fb).sign) else 1)
                    * P.decode(x, fa).mag * P.decode(y, fb).mag for x, y in zip(a, b))
        cv = X.decode(C.FP32, c)
        exact += -cv.mag if cv.sign else cv.mag
        assert not flags & (C.UF | C.DZ | C.NV)
        if exact == 0:
            continue
        r = X.decode(C.FP32, bits)
        assert r.kind == "fin"
        rv = -r.mag if r.sign else r.mag
        assert (rv == exact) == (not flags & C.NX)
        if rm == C.RTZ:
            assert abs(rv) <= abs(exact)
        elif rm == C.RDN:
            assert rv <= exact
        elif rm == C.RUP:
            assert rv >= exact
        # one ulp of the result bounds the error (two halves in RNE/RMM)
        e = X._ilog2(r.mag) if r.mag else -149
        ulp = Fraction(2) ** (max(e, -126) - 23)
        lim = ulp / 2 if rm in (C.RNE, C.RMM) else ulp
        assert abs(rv - exact) <= lim


# ------------------------------------------------------------------ conversions
def _fp32(x):
    return int(np.array([x], dtype=np.float32).view(np.uint32)[0])


def test_narrow_hand_values():
    n = P.fp8_from
    T = C.T_FP32
    # E4M3 limits: 448 exact, 464 a tie to 448, above it NaN (SAT = 0) or 448 (SAT = 1)
    assert n(T, _fp32(448), E4M3, C.RNE, 0) == (0x7E, 0)
    assert n(T, _fp32(464), E4M3, C.RNE, 0) == (0x7E, C.NX)
    assert n(T, _fp32(464), E4M3, C.RMM, 0) == (0x7F, C.OF | C.NX)
    assert n(T, _fp32(465), E4M3, C.RNE, 0) == (0x7F, C.OF | C.NX)
    assert n(T, _fp32(465), E4M3, C.RNE, 1) == (0x7E, C.OF | C.NX)
    assert n(T, _fp32(-465), E4M3, C.RNE, 0) == (0x7F, C.OF | C.NX)
    assert n(T, _fp32(-465), E4M3, C.RNE, 1) == (0xFE, C.OF | C.NX)
    # toward zero: below 480 no overflow; from 480 on overflow to 448
    assert n(T, _fp32(470), E4M3, C.RTZ, 0) == (0x7E, C.NX)
    assert n(T, _fp32(480), E4M3, C.RTZ, 0) == (0x7E, C.OF | C.NX)
    assert n(T, _fp32(449), E4M3, C.RUP, 0) == (0x7F, C.OF | C.NX)
    assert n(T, _fp32(449), E4M3, C.RDN, 0) == (0x7E, C.NX)
    assert n(T, _fp32(-480), E4M3, C.RDN, 0) == (0x7F, C.OF | C.NX)
    assert n(T, _fp32(-480), E4M3, C.RUP, 0) == (0xFE, C.OF | C.NX)
    assert n(T, _fp32(1e6), E4M3, C.RUP, 1) == (0x7E, C.OF | C.NX)
    # E5M2 limits: 57,344; 61,440 a tie that rounds to 65,536 (even): infinity
    assert n(T, _fp32(57344), E5M2, C.RNE, 0) == (0x7B, 0)
    assert n(T, _fp32(61439), E5M2, C.RNE, 0) == (0x7B, C.NX)
    assert n(T, _fp32(61440), E5M2, C.RNE, 0) == (0x7C, C.OF | C.NX)
    assert n(T, _fp32(61440), E5M2, C.RNE, 1) == (0x7B, C.OF | C.NX)
    assert n(T, _fp32(65536), E5M2, C.RTZ, 0) == (0x7B, C.OF | C.NX)
    assert n(T, _fp32(-65536), E5M2, C.RDN, 0) == (0xFC, C.OF | C.NX)
    assert n(T, _fp32(-65536), E5M2, C.RUP, 0) == (0xFB, C.OF | C.NX)
    # infinities, NaNs and zeros
    assert n(T, INF32, E4M3, C.RNE, 0) == (0x7F, C.NV)
    assert n(T, NINF32, E4M3, C.RTZ, 1) == (0xFE, 0)
    assert n(T, NINF32, E5M2, C.RNE, 0) == (0xFC, 0)
    assert n(T, INF32, E5M2, C.RNE, 1) == (0x7B, 0)
    assert n(T, 0x7FA00000, E4M3, C.RNE, 0) == (0x7F, C.NV)
    assert n(T, 0xFFC00000, E5M2, C.RNE, 1) == (0x7E, 0)
    assert n(C.T_FP16, 0x7D00, E5M2, C.RNE, 0) == (0x7E, C.NV)
    assert n(C.T_BF16, 0xFFA0, E4M3, C.RNE, 0) == (0x7F, C.NV)
    assert n(T, 0x80000000, E4M3, C.RUP, 0) == (0x80, 0)
    assert n(C.T_FP16, 0x0000, E5M2, C.RDN, 1) == (0x00, 0)
    # subnormal range: 2^-10 is half of the E4M3 minimum 2^-9
    assert n(T, _fp32(2 ** -10), E4M3, C.RNE, 0) == (0x00, C.UF | C.NX)
    assert n(T, _fp32(2 ** -10), E4M3, C.RMM, 0) == (0x01, C.UF | C.NX)
    assert n(T, _fp32(-2 ** -10), E4M3, C.RDN, 0) == (0x81, C.UF | C.NX)
    assert n(T, _fp32(3 * 2 ** -11), E4M3, C.RNE, 0) == (0x01, C.UF | C.NX)
    assert n(T, _fp32(2 ** -9), E4M3, C.RNE, 0) == (0x01, 0)
    assert n(T, _fp32(2 ** -16), E5M2, C.RNE, 0) == (0x01, 0)
    assert n(T, 1, E5M2, C.RUP, 0) == (0x01, C.UF | C.NX)
    # tininess after rounding: 31 x 2^-11 (just below 2^-6) rounds to 2^-6, no UF
    assert n(T, _fp32(31 * 2 ** -11), E4M3, C.RNE, 0) == (0x08, C.NX)
    assert n(T, _fp32(31 * 2 ** -11), E4M3, C.RTZ, 0) == (0x07, C.UF | C.NX)
    # a narrowing with one rounding: 1 + 2^-4 + 2^-20 -> E4M3 RNE rounds up
    assert n(T, _fp32(1 + 2 ** -4 + 2 ** -20), E4M3, C.RNE, 0) == (0x39, C.NX)
    assert n(T, _fp32(1 + 2 ** -4), E4M3, C.RNE, 0) == (0x38, C.NX)


def test_widen_hand_values():
    w = P.fp8_to
    assert w(0x7E, E4M3, C.T_FP32) == (0x43E00000, 0)
    assert w(0x7B, E5M2, C.T_FP32) == (0x47600000, 0)
    assert w(0x7B, E5M2, C.T_FP16) == (0x7B00, 0)
    assert w(0x01, E4M3, C.T_FP16) == (0x1800, 0)
    assert w(0x01, E5M2, C.T_FP16) == (0x0100, 0)
    assert w(0x81, E5M2, C.T_BF16) == (0xB780, 0)
    assert w(0x7F, E4M3, C.T_FP32) == (QNAN32, 0)
    assert w(0xFF, E4M3, C.T_FP16) == (0x7E00, 0)
    assert w(0x7D, E5M2, C.T_FP32) == (QNAN32, C.NV)
    assert w(0xFE, E5M2, C.T_BF16) == (0x7FC0, 0)
    assert w(0xFC, E5M2, C.T_BF16) == (0xFF80, 0)
    assert w(0x7C, E5M2, C.T_FP16) == (0x7C00, 0)
    assert w(0x80, E4M3, C.T_FP32) == (0x80000000, 0)


_NP = {C.T_FP32: np.float32, C.T_FP16: np.float16, C.T_BF16: ml_dtypes.bfloat16}
_UI = {C.T_FP32: np.uint32, C.T_FP16: np.uint16, C.T_BF16: np.uint16}


@pytest.mark.parametrize("fmt", [E4M3, E5M2])
@pytest.mark.parametrize("dst", [C.T_FP32, C.T_FP16, C.T_BF16])
def test_widen_matches_ml_dtypes(fmt, dst):
    for byte in range(256):
        bits, flags = P.fp8_to(byte, fmt, dst)
        m = np.array([byte], dtype=np.uint8).view(P.NP8[fmt]).astype(_NP[dst])
        mb = int(m.view(_UI[dst])[0])
        v = P.decode(byte, fmt)
        if v.kind == "nan":
            assert bits == X.QNAN[{C.T_FP32: C.FP32, C.T_FP16: C.FP16,
                                   C.T_BF16: C.BF16}[dst]]
            assert flags == (C.NV if v.snan else 0)
            assert np.isnan(m[0])
        else:
            assert (bits, flags) == (mb, 0), (hex(byte), hex(bits), hex(mb))


def _src_codes(src, rng):
    if src in (C.T_FP16, C.T_BF16):
        return range(1 << 16)
    codes = [rng.getrandbits(32) for _ in range(2000)]
    # exponents around the FP8 ranges (2^-20 .. 2^17), and ties of both formats
    codes += [(rng.getrandbits(1) << 31) | (rng.randint(107, 144) << 23) | rng.getrandbits(23)
              for _ in range(8000)]
    for e in range(107, 145):
        for tail in (0x040000, 0x080000, 0x100000, 0x200000, 0x0C0000, 0x180000, 0x300000):
            codes += [(e << 23) | tail, (1 << 31) | (e << 23) | tail,
                      (e << 23) | tail | 1, (e << 23) | tail - 1]
    return codes


@pytest.mark.parametrize("src", [C.T_FP32, C.T_FP16, C.T_BF16])
@pytest.mark.parametrize("fmt", [E4M3, E5M2])
def test_narrow_rne_matches_ml_dtypes(src, fmt):
    """Round to nearest, SAT = 0, against ml-dtypes' astype. Where ml-dtypes
    and the specification differ, only NaN-ness is compared: ml-dtypes keeps
    a NaN's sign (0xFF / 0xFE for a negative NaN, also for -inf and a
    negative overflow to E4M3) where the specification gives the positive
    canonical NaN."""
    rng = random.Random(0x8000 + 4 * src + fmt)
    for bits in _src_codes(src, rng):
        got, flags = P.fp8_from(src, bits, fmt, C.RNE, 0)
        ml = P.ml_narrow_rne(src, bits, fmt)
        if P.decode(got, fmt).kind == "nan":
            assert got == P.QNAN8[fmt]
            assert P.decode(ml, fmt).kind == "nan", (hex(bits), hex(got), hex(ml))
        else:
            assert got == ml, (hex(bits), hex(got), hex(ml))


def _grid(fmt):
    """Non-negative finite FP8 magnitudes (sorted Fractions) with their codes,
    and the value one step beyond the largest (the overflow stand-in, code
    parity odd for E4M3 1.111 x 2^8 = 480, even for E5M2 1.00 x 2^16)."""
    vals = {}
    for byte in range(128):
        v = P.decode(byte, fmt)
        if v.kind == "fin":
            vals.setdefault(v.mag, byte)
    beyond = {E4M3: (Fraction(480), 0x7F), E5M2: (Fraction(65536), 0x7C)}[fmt]
    items = sorted(vals.items())
    return [m for m, _ in items], [b for _, b in items], beyond


def _oracle(fmt, x, rm, sat, grid):
    """Rounding of a finite non-zero Fraction x by a search among the
    neighbouring FP8 values (no exponent arithmetic); returns (byte, NX, OF)."""
    mags, codes, (beyond, beyond_code) = grid
    sign = 1 if x < 0 else 0
    ax = abs(x)
    if ax >= beyond:
        over = True
    else:
        i = bisect.bisect_right(mags, ax) - 1
        lo = (mags[i], codes[i])
        if lo[0] == ax:
            return lo[1] | (sign << 7), False, False
        hi = (mags[i + 1], codes[i + 1]) if i + 1 < len(mags) else (beyond, beyond_code)
        if rm == C.RTZ:
            pick = lo
        elif rm == C.RUP:
            pick = lo if sign else hi
        elif rm == C.RDN:
            pick = hi if sign else lo
        else:
            mid = (lo[0] + hi[0]) / 2
            if ax != mid:
                pick = lo if ax < mid else hi
            elif rm == C.RMM:
                pick = hi
            else:
                pick = lo if (lo[1] & 1) == 0 else hi
        over = pick[0] > P.MAXVAL8[fmt]
        if not over:
            return pick[1] | (sign << 7), True, False
    to_inf = rm in (C.RNE, C.RMM) or (rm == C.RUP and not sign) or (rm == C.RDN and sign)
    if sat or not to_inf:
        return P.MAXFIN8[fmt] | (sign << 7), True, True
    return (P.INF8_E5M2 | (sign << 7)) if fmt == E5M2 else 0x7F, True, True


@pytest.mark.parametrize("src", [C.T_FP32, C.T_FP16, C.T_BF16])
@pytest.mark.parametrize("fmt", [E4M3, E5M2])
def test_narrow_all_modes_against_neighbour_search(src, fmt):
    rng = random.Random(0x5A7 + 4 * src + fmt)
    grid = _grid(fmt)
    sfmt = {C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}[src]
    codes = rng.sample(list(_src_codes(src, rng)), 3000)
    for bits in codes:
        v = X.decode(sfmt, bits)
        if v.kind != "fin" or v.mag == 0:
            continue
        x = -v.mag if v.sign else v.mag
        for rm in range(5):
            for sat in (0, 1):
                got, flags = P.fp8_from(src, bits, fmt, rm, sat)
                byte, nx, of = _oracle(fmt, x, rm, sat, grid)
                assert got == byte, (hex(bits), rm, sat, hex(got), hex(byte))
                assert bool(flags & C.NX) == nx and bool(flags & C.OF) == of, \
                    (hex(bits), rm, sat, flags)
                assert not flags & (C.NV | C.DZ)
                if flags & C.UF:
                    assert nx and v.mag < Fraction(2) ** P.EMIN8[fmt]


# ------------------------------------------------------------------ instruction level
# MISC CVT with F8CVT through the instruction-level model (model.py, misc_class,
# cvt_arith.cvt8): element layout, VL and tail, destination groups, flags,
# traps, legality. Expected element values come from ml-dtypes where it
# follows the specification (widening; round-to-nearest narrowing without a
# NaN source or a saturated result) and from fp8.py otherwise.
from .encode import clrtrap, misc, setrm, settrap, setvl, setvl_any  # noqa: E402
from .memory import MemImage  # noqa: E402
from .misc_class import f8_bits  # noqa: E402
from .model import Geometry, OgvModel  # noqa: E402

_WIDTH = {C.T_FP32: 32, C.T_FP16: 16, C.T_BF16: 16}


def _m(config=0):
    g = Geometry.of_config(config)
    return OgvModel(g, MemImage(1 << 16, g.beat_bytes))


def _cvt8(vd, vs2, stype, dtype, f8a, sat=0, rm=C.RNE, htag=0, **bits):
    f = misc(C.CVT, vd, 0, vs2, fmt=0, rm=rm, stype=stype, dtype=dtype, htag=htag)
    f[0] |= f8_bits(f8a, sat=sat, **bits)
    return f


def _fill(m, reg, nregs, width, vals):
    for i, v in enumerate(vals[: nregs * m.g.vlen // width]):
        m.set_elem(m.vrf, reg, i, width, v)


def _ml_of(dst, bits):
    return np.array([bits], dtype=_UI[dst]).view(_NP[dst])


def _illegal(m, frame):
    r = m.execute(frame).rsp
    m.execute(clrtrap())
    return (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)


@pytest.mark.parametrize("config", [0, 1])
@pytest.mark.parametrize("fmt", [E4M3, E5M2])
@pytest.mark.parametrize("dst", [C.T_FP32, C.T_FP16, C.T_BF16])
def test_instr_widen_every_code(config, fmt, dst):
    """Every FP8 code widened (LMUL 1 and the largest legal LMUL), element
    values against ml-dtypes, NaNs the canonical NaN, NV only for the E5M2
    signaling NaN, the tail above VL kept."""
    m = _m(config)
    dw = _WIDTH[dst]
    for lmul in (1, 8 * 8 // dw):
        vlmax = lmul * m.g.vlen // 8
        dregs = max(1, lmul * dw // 8)
        codes = [(k * 37 + 5) & 0xFF for k in range(vlmax)]
        codes[:min(256, vlmax)] = list(range(min(256, vlmax)))
        for start in range(0, 256, vlmax):
            vals = [(start + k) & 0xFF for k in range(vlmax)] if vlmax < 256 else codes
            vl = vlmax - 3
            m.execute(setvl_any(vlmax, 8, lmul))
            _fill(m, 8, lmul, 8, vals)
            _fill(m, 16, dregs, dw, [0x5A5A5A5A & ((1 << dw) - 1)] * (dregs * m.g.vlen // dw))
            m.execute(setvl_any(vl, 8, lmul))
            r = m.execute(_cvt8(16, 8, 0, dst, fmt)).rsp
            want_nv = any(P.decode(b, fmt).kind == "nan" and P.decode(b, fmt).snan
                          for b in vals[:vl])
            assert (r.status, r.flags) == (C.ST_OK, C.NV if want_nv else 0)
            for i in range(vl):
                got = m.get_elem(16, i, dw)
                ml = np.array([vals[i]], dtype=np.uint8).view(P.NP8[fmt]).astype(_NP[dst])
                if np.isnan(ml[0]):
                    assert got == {32: QNAN32, 16: 0x7E00 if dst == C.T_FP16 else 0x7FC0}[dw]
                else:
                    assert got == int(ml.view(_UI[dst])[0]), (hex(vals[i]), hex(got))
            for i in range(vl, dregs * m.g.vlen // dw):
                assert m.get_elem(16, i, dw) == 0x5A5A5A5A & ((1 << dw) - 1)


@pytest.mark.parametrize("src", [C.T_FP32, C.T_FP16, C.T_BF16])
@pytest.mark.parametrize("fmt", [E4M3, E5M2])
def test_instr_narrow_all_modes(src, fmt):
    """Narrowing of boundary and random sources in the five modes (static and
    dynamic) and both SAT values: each element as fp8.py gives it, RNE
    elements against ml-dtypes where it applies, flags the OR of the active
    elements', the tail kept."""
    m = _m(0)
    rng = random.Random(0xF8C0 + 4 * src + fmt)
    sw = _WIDTH[src]
    lmul = 8
    vlmax = lmul * m.g.vlen // sw
    dregs = max(1, lmul * 8 // sw)
    codes = list(_src_codes(src, rng))
    codes = rng.sample(codes, min(len(codes), 4 * vlmax))
    for k in range(0, len(codes), vlmax):
        vals = codes[k:k + vlmax]
        vl = len(vals) - (k // vlmax)
        m.execute(setvl(vlmax, sw, lmul))
        _fill(m, 0, lmul, sw, vals)
        for rm in (C.RNE, C.RTZ, C.RDN, C.RUP, C.RMM, C.RM_DYN):
            for sat in (0, 1):
                if rm == C.RM_DYN:
                    m.execute(setrm(C.RUP))
                eff = C.RUP if rm == C.RM_DYN else rm
                _fill(m, 8, dregs, 8, [0xA5] * (dregs * m.g.vlen // 8))
                m.execute(setvl(vl, sw, lmul))
                r = m.execute(_cvt8(8, 0, src, 0, fmt, sat, rm)).rsp
                assert r.status == C.ST_OK
                fl = 0
                for i in range(vl):
                    want, f = P.fp8_from(src, vals[i], fmt, eff, sat)
                    fl |= f
                    got = m.get_elem(8, i, 8)
                    assert got == want, (hex(vals[i]), eff, sat)
                    if eff == C.RNE and not sat and got != P.QNAN8[fmt]:
                        assert got == P.ml_narrow_rne(src, vals[i], fmt)
                assert r.flags == fl
                assert all(m.get_elem(8, i, 8) == 0xA5 for i in range(vl, dregs * 64))


def test_instr_trap_lowest_element_and_rollback():
    m = _m(0)
    m.execute(setvl(16, 32, 1))
    vals = [_fp32(1.0)] * 16
    vals[5] = _fp32(1000.0)     # overflow in E4M3
    vals[9] = _fp32(2 ** -12)   # underflow
    vals[12] = 0x7F800001       # signaling NaN
    _fill(m, 4, 1, 32, vals)
    _fill(m, 8, 1, 8, [0x33] * 64)
    m.execute(settrap(C.UF | C.NV))
    before = bytes(m.reg_bytes(8, 1))
    r = m.execute(_cvt8(8, 4, C.T_FP32, 0, E4M3, htag=0x77)).rsp
    assert (r.status, r.cause, r.elem, r.htag) == (C.ST_TRAP, C.C_FP, 9, 0x77)
    assert r.flags == C.OF | C.NX | C.UF | C.NV
    assert bytes(m.reg_bytes(8, 1)) == before and m.accrued == 0
    m.execute(clrtrap())
    # VL below the trapping element: no trap; SAT = 1 turns the overflow into 448
    m.execute(settrap(C.OF))
    m.execute(setvl(5, 32, 1))
    assert m.execute(_cvt8(8, 4, C.T_FP32, 0, E4M3, sat=1)).rsp.status == C.ST_OK
    m.execute(setvl(6, 32, 1))
    r = m.execute(_cvt8(8, 4, C.T_FP32, 0, E4M3, sat=1)).rsp
    assert (r.status, r.elem, r.flags) == (C.ST_TRAP, 5, C.OF | C.NX)
    m.execute(clrtrap())
    # widening: NV of the E5M2 signaling NaN traps at its element
    m.execute(settrap(C.NV))
    m.execute(setvl_any(40, 8, 1))
    _fill(m, 2, 1, 8, [0x3C] * 30 + [0x7D] + [0x3C] * 33)
    r = m.execute(_cvt8(4, 2, 0, C.T_FP32, E5M2)).rsp
    assert (r.status, r.cause, r.elem, r.flags) == (C.ST_TRAP, C.C_FP, 30, C.NV)
    m.execute(clrtrap())
    r = m.execute(_cvt8(4, 2, 0, C.T_FP32, E4M3)).rsp   # the same code is finite in E4M3
    assert (r.status, r.flags) == (C.ST_OK, 0)


def test_instr_vl_zero_and_groups():
    m = _m(0)
    _fill(m, 16, 8, 32, [0x12345678] * 128)
    before = bytes(m.vrf)
    m.execute(setvl_any(0, 8, 2))
    r = m.execute(_cvt8(16, 2, 0, C.T_FP32, E4M3)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0) and bytes(m.vrf) == before
    # LMUL 2 FP8 -> FP32: 8 destination registers, VD aligned to 8
    m.execute(setvl_any(128, 8, 2))
    assert m.execute(_cvt8(16, 2, 0, C.T_FP32, E4M3)).rsp.status == C.ST_OK
    assert _illegal(m, _cvt8(12, 2, 0, C.T_FP32, E4M3))      # VD not aligned to 8
    assert _illegal(m, _cvt8(16, 3, 0, C.T_FP32, E4M3))      # VS2 not aligned to LMUL
    assert _illegal(m, _cvt8(16, 18, 0, C.T_FP32, E4M3))     # overlap
    assert _illegal(m, _cvt8(16, 18, 0, C.T_FP16, E4M3))     # 4 registers at 16: overlap
    assert not _illegal(m, _cvt8(16, 22, 0, C.T_FP16, E4M3))
    assert not _illegal(m, _cvt8(20, 16, 0, C.T_FP16, E4M3))
    # LMUL 4: FP16 (8 registers) is legal, FP32 (16) is not; LMUL 8 FP16 (16) not
    m.execute(setvl_any(256, 8, 4))
    assert not _illegal(m, _cvt8(8, 16, 0, C.T_BF16, E5M2))
    assert _illegal(m, _cvt8(0, 16, 0, C.T_FP32, E5M2))
    m.execute(setvl_any(512, 8, 8))
    assert _illegal(m, _cvt8(0, 8, 0, C.T_FP16, E5M2))
    # narrowing: LMUL 8 FP32 -> FP8 is 2 registers, FP16 -> FP8 4; VD aligned to them
    m.execute(setvl(128, 32, 8))
    assert not _illegal(m, _cvt8(2, 8, C.T_FP32, 0, E4M3))
    assert _illegal(m, _cvt8(3, 8, C.T_FP32, 0, E4M3))
    assert _illegal(m, _cvt8(10, 8, C.T_FP32, 0, E4M3))      # inside the source group
    m.execute(setvl(256, 16, 8))
    assert not _illegal(m, _cvt8(4, 8, C.T_FP16, 0, E5M2))
    assert _illegal(m, _cvt8(2, 8, C.T_FP16, 0, E5M2))
    # LMUL 1 narrowing: one destination register, overlap when VD is VS2
    m.execute(setvl(16, 32, 1))
    assert _illegal(m, _cvt8(4, 4, C.T_FP32, 0, E4M3))
    assert not _illegal(m, _cvt8(5, 4, C.T_FP32, 0, E4M3))
    # the machine-check destination of a widening FP8 convert is its whole group
    m.execute(setvl_any(128, 8, 2))
    assert m.dest_group(_cvt8(8, 2, 0, C.T_FP32, E4M3)) == (8, 8)


def test_instr_legality():
    m = _m(0)
    m.execute(setvl_any(16, 8, 1))
    w = _cvt8  # widening at SEW 8
    assert not _illegal(m, w(8, 2, 0, C.T_FP32, E5M2))
    assert _illegal(m, w(8, 2, 0, C.T_FP32, E5M2, sat=1))         # SAT on widening
    assert _illegal(m, w(8, 2, C.T_FP16, C.T_FP32, E5M2))         # both types non-zero
    assert _illegal(m, w(8, 2, 0, 0, E4M3))                       # FP64 on the other side
    for t in (C.T_I32, C.T_U32, C.T_I64, C.T_U64):
        assert _illegal(m, w(8, 2, 0, t, E4M3))
    assert _illegal(m, w(8, 2, 0, C.T_FP32, E4M3, f8b=1))         # F8B on MISC
    assert _illegal(m, misc(C.CVT, 8, 0, 2, stype=0, dtype=C.T_FP32))  # SEW 8, no F8CVT
    f = misc(C.MVVV, 8, 0, 2, fmt=0)
    assert _illegal(m, f)                                          # SEW 8, another function
    # narrowing: SEW must be the source width
    for sew, src, ok in ((32, C.T_FP32, True), (16, C.T_FP16, True), (16, C.T_BF16, True),
                         (32, C.T_FP16, False), (16, C.T_FP32, False), (64, C.T_FP32, False),
                         (8, C.T_FP32, False)):
        m.execute(setvl_any(8, sew, 1))
        for sat in (0, 1):
            assert _illegal(m, w(8, 2, src, 0, E4M3, sat)) != ok, (sew, src, sat)
    m.execute(setvl(8, 64, 1))
    assert _illegal(m, w(8, 2, C.T_FP64, 0, E4M3))                 # FP64 source
    m.execute(setvl(8, 32, 1))
    for t in (C.T_I32, C.T_U32):
        assert _illegal(m, w(8, 2, t, 0, E4M3))
    # F8A or SAT without F8CVT; FP8 bits on another MISC function or class
    assert not _illegal(m, misc(C.CVT, 8, 0, 2, stype=C.T_FP32, dtype=C.T_FP16))
    for bits in (dict(f8a=1, f8cvt=0), dict(f8a=0, f8cvt=0, sat=1)):
        f = misc(C.CVT, 8, 0, 2, stype=C.T_FP32, dtype=C.T_FP16)
        f[0] |= f8_bits(**bits)
        assert _illegal(m, f), bits
    for bits in (dict(f8a=1, f8cvt=0), dict(f8a=0, f8cvt=1), dict(f8a=0, f8cvt=0, sat=1)):
        f = misc(C.MIN, 8, 4, 2, fmt=C.FP32)
        f[0] |= f8_bits(**bits)
        assert _illegal(m, f), bits
    # VSCALAR on CVT is illegal, also with F8CVT; the reserved bits 43:40 stay reserved
    f = misc(C.CVT, 8, 0, 2, stype=C.T_FP32, dtype=0, scalar=0)
    f[0] |= f8_bits(0)
    assert _illegal(m, f)
    f = _cvt8(8, 2, C.T_FP32, 0, E4M3)
    f[0] |= 1 << 41
    assert _illegal(m, f)
    # FMT is not checked for CVT with F8CVT
    f = misc(C.CVT, 8, 0, 2, fmt=C.FP64, stype=C.T_FP32, dtype=0)
    f[0] |= f8_bits(1, sat=1)
    assert not _illegal(m, f)


def test_instr_safety_config_groups():
    """The safety-monitor configuration (VLEN 128): VLMAX 16 at SEW 8 LMUL 1."""
    m = _m(1)
    assert m.execute(setvl_any(100, 8, 1)).rsp.result == 16
    _fill(m, 2, 1, 8, list(range(0x30, 0x40)))
    assert m.execute(_cvt8(4, 2, 0, C.T_FP32, E4M3)).rsp.status == C.ST_OK
    assert [m.get_elem(4, i, 32) for i in (0, 15)] == [_fp32(0.5), _fp32(1.875)]
    m.execute(setvl(16, 32, 4))
    assert m.execute(_cvt8(1, 4, C.T_FP32, 0, E4M3)).rsp.status == C.ST_OK
    assert [m.get_elem(1, i, 8) for i in (0, 15)] == [0x30, 0x3F]
