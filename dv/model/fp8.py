"""FP8 (OFP8 E4M3 and E5M2) part of the reference model: decode, the fused
four-way dot product FDOT4 and the FP8 conversions.

Written from the programming model (FP8 and the four-way dot product) and the
misc and convert pipe chapter (FP8 conversions):

- E4M3: bias 7, 3 fraction bits, subnormals, no infinity, NaN only at
  S.1111.111 (quiet), largest finite 448. E5M2: bias 15, 2 fraction bits,
  IEEE 754 infinities (S.11111.00), signaling NaN S.11111.01, quiet NaNs
  S.11111.1x, largest finite 57,344. Canonical FP8 NaN results: E4M3 0x7F,
  E5M2 0x7E.
- FDOT4: round(c + sum of four exact FP8 products), the sum exact (Fraction)
  and one rounding to FP32 through fpexact.round_value, with the
  specification's special-case table.
- Widening FP8 to FP32, FP16 or BF16 is exact; narrowing from FP32, FP16 or
  BF16 to FP8 rounds once in all five modes, with or without saturation.

FP8 values come from the bit fields (decode8) and are cross-checked against
ml-dtypes (float8_e4m3fn, float8_e5m2) over all 256 codes of each format at
import; the model's round-to-nearest narrowing is cross-checked against
ml-dtypes' astype in the self-test (dv/model/test_fp8.py). ml-dtypes differs
from the specification in NaN results only: it keeps the sign of a NaN
(negative NaN gives 0xFF / 0xFE where the specification gives the positive
canonical NaN) and raises no flags.
"""

from fractions import Fraction

import ml_dtypes
import numpy as np

from . import consts as C
from . import fpexact as X

# FP8 formats (the F8A / F8B command bits)
E4M3, E5M2 = 0, 1
FP8_NAMES = ["E4M3", "E5M2"]
NP8 = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}

# (exponent bits, fraction bits, bias)
GEOM8 = {E4M3: (4, 3, 7), E5M2: (5, 2, 15)}
MAXFIN8 = {E4M3: 0x7E, E5M2: 0x7B}          # 448 and 57,344 (positive codes)
MAXVAL8 = {E4M3: Fraction(448), E5M2: Fraction(57344)}
QNAN8 = {E4M3: 0x7F, E5M2: 0x7E}
INF8_E5M2 = 0x7C
EMIN8 = {E4M3: -6, E5M2: -14}                # exponent of the smallest normal

QNAN32 = X.QNAN[C.FP32]


def decode8(byte, fmt):
    """Value of an FP8 byte from its bit fields, as an fpexact.Val."""
    eb, mb, bias = GEOM8[fmt]
    byte &= 0xFF
    sign = byte >> 7
    exp = (byte >> mb) & ((1 << eb) - 1)
    man = byte & ((1 << mb) - 1)
    if fmt == E4M3:
        if exp == 0xF and man == 0x7:
            return X.Val("nan", sign, snan=False)
    elif exp == 0x1F:
        if man == 0:
            return X.Val("inf", sign)
        return X.Val("nan", sign, snan=not (man >> (mb - 1)) & 1)
    if exp == 0:
        return X.Val("fin", sign, Fraction(man, 1 << mb) * Fraction(2) ** (1 - bias))
    return X.Val("fin", sign, Fraction((1 << mb) | man, 1 << mb) * Fraction(2) ** (exp - bias))


def ml_value(byte, fmt):
    """The value of an FP8 byte from ml-dtypes, as a Python float."""
    return float(np.array([byte & 0xFF], dtype=np.uint8).view(NP8[fmt])[0])


def _cross_check_decode():
    """Every code of both formats: the bit-field decode against ml-dtypes."""
    for fmt in (E4M3, E5M2):
        for byte in range(256):
            v = decode8(byte, fmt)
            m = ml_value(byte, fmt)
            if v.kind == "nan":
                ok = m != m
            elif v.kind == "inf":
                ok = m == (-np.inf if v.sign else np.inf)
            else:
                ok = (m == m and abs(m) != np.inf and Fraction(abs(m)) == v.mag
                      and (np.signbit(m) == bool(v.sign)))
            if not ok:
                raise AssertionError(f"FP8 decode of {FP8_NAMES[fmt]} 0x{byte:02x}: "
                                     f"fields {v.kind} {v.sign} {v.mag}, ml-dtypes {m}")


_cross_check_decode()

# Decoded codes, computed once.
_TABLE = {fmt: [decode8(b, fmt) for b in range(256)] for fmt in (E4M3, E5M2)}


def decode(byte, fmt):
    """Decoded FP8 byte (a shared fpexact.Val; do not modify)."""
    return _TABLE[fmt][byte & 0xFF]


# ---------------------------------------------------------------- FDOT4
def fdot4_ref(a_bytes, b_bytes, c_bits, fmt_a, fmt_b, rm):
    """FDOT4 of one FP32 element: round(c + sum_k a[k] x b[k]) with the four
    products and their sum exact and one rounding to FP32 in mode rm (0 RNE,
    1 RTZ, 2 RDN, 3 RUP, 4 RMM). a_bytes and b_bytes are four FP8 bytes each
    (formats fmt_a, fmt_b: 0 E4M3, 1 E5M2), c_bits the FP32 addend's bits.
    Returns (FP32 result bits, flags_t: NX bit 0, UF 1, OF 2, DZ 3, NV 4)."""
    a = [decode(x, fmt_a) for x in a_bytes]
    b = [decode(x, fmt_b) for x in b_bytes]
    c = X.decode(C.FP32, c_bits & 0xFFFFFFFF)
    if len(a) != 4 or len(b) != 4:
        raise ValueError("FDOT4 takes four FP8 values of a and four of b")
    ops = a + b + [c]
    any_nan = any(v.kind == "nan" for v in ops)
    any_snan = any(v.kind == "nan" and v.snan for v in ops)
    inf_zero = any((x.kind == "inf" and y.is_zero()) or (y.kind == "inf" and x.is_zero())
                   for x, y in zip(a, b))
    # infinite terms: products with an infinite factor (and no NaN factor), and c
    inf_signs = set()
    for x, y in zip(a, b):
        if (x.kind == "inf" or y.kind == "inf") and x.kind != "nan" and y.kind != "nan":
            if not (x.is_zero() or y.is_zero()):
                inf_signs.add(x.sign ^ y.sign)
    if c.kind == "inf":
        inf_signs.add(c.sign)
    inf_inf = len(inf_signs) == 2
    if any_nan:
        # NV for a signaling NaN, or a row below (inf x 0; inf - inf)
        return QNAN32, (C.NV if (any_snan or inf_zero or inf_inf) else 0)
    if inf_zero or inf_inf:
        return QNAN32, C.NV
    if inf_signs:
        return X.pack_inf(C.FP32, inf_signs.pop()), 0
    # all finite: exact sum
    prods = [(x.sign ^ y.sign, x.mag * y.mag) for x, y in zip(a, b)]
    total = sum((-m if s else m) for s, m in prods) + (-c.mag if c.sign else c.mag)
    if total == 0:
        zero_terms = [s for s, m in prods if m == 0]
        all_zero = len(zero_terms) == 4 and c.mag == 0
        signs = zero_terms + [c.sign]
        if all_zero and len(set(signs)) == 1:
            return signs[0] << 31, 0
        return (1 << 31 if rm == C.RDN else 0), 0
    return X.round_value(C.FP32, 1 if total < 0 else 0, abs(total), rm)


# ---------------------------------------------------------------- conversions
_DST_FMT = {C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}


def fp8_to(byte, fmt8, dst_type):
    """Widening FP8 (fmt8) to FP32, FP16 or BF16 (DTYPE 1, 2 or 3): exact.
    NaN gives the canonical NaN of the destination (NV for an E5M2
    signaling NaN); infinities and zeros keep their sign. Returns (bits, flags)."""
    fmt = _DST_FMT[dst_type]
    v = decode(byte, fmt8)
    eb, mb = X.GEOM[fmt]
    if v.kind == "nan":
        return X.QNAN[fmt], (C.NV if v.snan else 0)
    if v.kind == "inf":
        return X.pack_inf(fmt, v.sign), 0
    if v.mag == 0:
        return v.sign << (eb + mb), 0
    bits, flags = X.round_value(fmt, v.sign, v.mag, C.RNE)
    assert flags == 0, "FP8 widening is exact"
    return bits, 0


def round8(fmt8, sign, mag, rm, sat):
    """Round sign x mag (mag a Fraction > 0) once into FP8 format fmt8 in mode
    rm, with saturation when sat. Tininess after rounding (UF when tiny and
    inexact); overflow when the result rounded with an unbounded exponent
    range exceeds the largest finite value (448 or 57,344). Returns (byte, flags)."""
    eb, mb, bias = GEOM8[fmt8]
    emin = EMIN8[fmt8]
    e = X._ilog2(mag)
    # rounded with an unbounded exponent range (precision mb + 1)
    q_unb = Fraction(2) ** (e - mb)
    n_unb, _ = X._round_int(mag / q_unb, sign, rm)
    r_unb = n_unb * q_unb
    sbit = sign << 7
    if r_unb > MAXVAL8[fmt8]:
        flags = C.OF | C.NX
        to_inf = (rm in (C.RNE, C.RMM) or (rm == C.RUP and not sign)
                  or (rm == C.RDN and sign))
        if sat or not to_inf:
            return sbit | MAXFIN8[fmt8], flags
        if fmt8 == E5M2:
            return sbit | INF8_E5M2, flags
        return QNAN8[E4M3], flags
    tiny = r_unb < Fraction(2) ** emin
    quantum = Fraction(2) ** (max(e, emin) - mb)
    n, inexact = X._round_int(mag / quantum, sign, rm)
    r = n * quantum
    flags = 0
    if inexact:
        flags |= C.NX
        if tiny:
            flags |= C.UF
    if r == 0:
        return sbit, flags
    if r < Fraction(2) ** emin:
        man = r / Fraction(2) ** (emin - mb)
        assert man.denominator == 1
        return sbit | int(man), flags
    er = X._ilog2(r)
    man = r / Fraction(2) ** (er - mb)
    assert man.denominator == 1
    return sbit | ((er + bias) << mb) | (int(man) - (1 << mb)), flags


_SRC_FMT = {C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}


def fp8_from(src_type, bits, fmt8, rm, sat):
    """Narrowing FP32, FP16 or BF16 (STYPE 1, 2 or 3) to FP8 (fmt8), rounded
    once in mode rm; sat selects OFP8's saturation mode. Returns (byte, flags).

    NaN: the canonical FP8 NaN, NV for a signaling NaN. Infinity: SAT = 0 the
    E5M2 infinity of its sign (no flag) or the E4M3 NaN with NV; SAT = 1 the
    largest finite value of its sign, no flag. Zeros keep their sign."""
    fmt = _SRC_FMT[src_type]
    v = X.decode(fmt, bits)
    if v.kind == "nan":
        return QNAN8[fmt8], (C.NV if v.snan else 0)
    if v.kind == "inf":
        if sat:
            return (v.sign << 7) | MAXFIN8[fmt8], 0
        if fmt8 == E5M2:
            return (v.sign << 7) | INF8_E5M2, 0
        return QNAN8[E4M3], C.NV
    if v.mag == 0:
        return v.sign << 7, 0
    return round8(fmt8, v.sign, v.mag, rm, sat)


def ml_narrow_rne(src_type, bits, fmt8):
    """Round-to-nearest narrowing by ml-dtypes' astype (for the cross-check):
    the source decoded by numpy / ml-dtypes, converted to float8. ml-dtypes
    keeps a NaN's sign and gives the E4M3 NaN for an infinity and for an
    overflow, without saturation."""
    if src_type == C.T_FP32:
        x = np.array([bits], dtype=np.uint32).view(np.float32)
    elif src_type == C.T_FP16:
        x = np.array([bits], dtype=np.uint16).view(np.float16)
    else:
        x = np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)
    return int(x.astype(NP8[fmt8]).view(np.uint8)[0])
