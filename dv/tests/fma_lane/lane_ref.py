"""Reference model of one FMA lane operation, written from the lane specification.

An operation is one 64-bit lane word per operand plus an fma_op_t. The model
returns the expected 64-bit result word and the two element flag sets
(flags_t: bit 0 NX, 1 UF, 2 OF, 3 DZ, 4 NV).

Expected values come from Berkeley SoftFloat (softfloatpy) for FP64, FP32,
FP16 and the widening forms, and for BF16 from ml-dtypes (round to nearest
even) and the exact-arithmetic model in exact_fma.py (all rounding modes and
all BF16 flags). The BF16 round-to-nearest-even value of the exact model is
compared with ml-dtypes on every call; a disagreement raises ModelError.

Widening (W_FP16, W_BF16): a and b are 16-bit elements at [15:0] and
[47:32]; the addend c is an FP32 value per 32-bit half, c[31:0] and
c[63:32], at the positions of the FP32 result. The result is one fused
FP32 operation on a and b converted exactly to FP32. Its round-to-nearest-
even value is compared on every call with an independent one: the exact
value of the sources as converted by numpy (FP16) or ml-dtypes (BF16),
rounded to float32 by numpy.
"""

import math
import struct

import ml_dtypes
import numpy as np
import softfloatpy as sf

import exact_fma as xf

# fma_op_t field positions (MSB first: fmt[1:0], widen, rm[2:0], neg_prod,
# neg_add, no_add), as declared in ogv_pkg.
OP_FMT_LSB = 7
OP_WIDEN_BIT = 6
OP_RM_LSB = 3
OP_NEG_PROD_BIT = 2
OP_NEG_ADD_BIT = 1
OP_NO_ADD_BIT = 0

FMT_FP64, FMT_FP32, FMT_FP16, FMT_BF16 = range(4)
FMT_NAMES = {FMT_FP64: "FP64", FMT_FP32: "FP32", FMT_FP16: "FP16", FMT_BF16: "BF16"}
RM_NAMES = ["RNE", "RTZ", "RDN", "RUP", "RMM"]

# Test-stream format labels: the lane format plus the widening variants.
LABELS = ["FP64", "FP32", "FP16", "BF16", "W_FP16", "W_BF16"]
LABEL_FMT = {
    "FP64": (FMT_FP64, 0),
    "FP32": (FMT_FP32, 0),
    "FP16": (FMT_FP16, 0),
    "BF16": (FMT_BF16, 0),
    "W_FP16": (FMT_FP16, 1),
    "W_BF16": (FMT_BF16, 1),
}
# Source element format, element count and bit positions (lsb, width) of the
# source and result elements in the 64-bit word.
LABEL_SRC = {
    "FP64": xf.FP64,
    "FP32": xf.FP32,
    "FP16": xf.FP16,
    "BF16": xf.BF16,
    "W_FP16": xf.FP16,
    "W_BF16": xf.BF16,
}
SRC_POS = {
    "FP64": [(0, 64)],
    "FP32": [(0, 32), (32, 32)],
    "FP16": [(0, 16), (32, 16)],
    "BF16": [(0, 16), (32, 16)],
    "W_FP16": [(0, 16), (32, 16)],
    "W_BF16": [(0, 16), (32, 16)],
}
RES_POS = {
    "FP64": [(0, 64)],
    "FP32": [(0, 32), (32, 32)],
    "FP16": [(0, 16), (32, 16)],
    "BF16": [(0, 16), (32, 16)],
    "W_FP16": [(0, 32), (32, 32)],
    "W_BF16": [(0, 32), (32, 32)],
}
# Addend element format and positions: the source format, except for the
# widening forms, whose addend is FP32 at the result positions.
LABEL_ADD = dict(LABEL_SRC, W_FP16=xf.FP32, W_BF16=xf.FP32)
C_POS = dict(SRC_POS, W_FP16=RES_POS["W_FP16"], W_BF16=RES_POS["W_BF16"])
# Formats whose result also appears on the early output (5 cycles).
EARLY_LABELS = {"FP32", "FP16", "BF16", "W_FP16", "W_BF16"}

# FDOT4 format pairs (a format, b format; 0 E4M3, 1 E5M2): four FP8 bytes of
# a and b per 32-bit half, an FP32 addend and an FP32 result per half.
DOT_LABELS = ["D_E4E4", "D_E4E5", "D_E5E4", "D_E5E5"]
DOT_FMT = {"D_E4E4": (0, 0), "D_E4E5": (0, 1), "D_E5E4": (1, 0), "D_E5E5": (1, 1)}
for _label in DOT_LABELS:
    RES_POS[_label] = [(0, 32), (32, 32)]
EARLY_LABELS |= set(DOT_LABELS)
ALL_LABELS = LABELS + DOT_LABELS


def encode_dot(fmt_a, fmt_b):
    """Pack an fma_dot_t {en, fmt_a, fmt_b} with en set into its 3-bit integer."""
    return 0b100 | (fmt_a << 1) | fmt_b

_SF_RM = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]


class ModelError(Exception):
    """The two independent BF16 references disagree."""


def encode_op(fmt, widen, rm, neg_prod, neg_add, no_add):
    """Pack an fma_op_t into its 9-bit integer."""
    return (
        (fmt << OP_FMT_LSB)
        | (int(widen) << OP_WIDEN_BIT)
        | (rm << OP_RM_LSB)
        | (int(neg_prod) << OP_NEG_PROD_BIT)
        | (int(neg_add) << OP_NEG_ADD_BIT)
        | int(no_add)
    )


def op_text(label, rm, neg_prod, neg_add, no_add):
    """Readable form of an operation for reports."""
    if no_add:
        kind = "nmul" if neg_prod else "mul"
    else:
        kind = ["fma", "fms", "nfma", "nfms"][int(neg_add) + 2 * int(neg_prod)]
    return f"{label} {RM_NAMES[rm]} {kind}"


def get_elem(word, pos):
    lsb, width = pos
    return (word >> lsb) & ((1 << width) - 1)


def pack_triples(label, elems):
    """(a, b, c) lane words of per-element (a, b, c, ...) tuples of a format label."""
    pos = (SRC_POS[label], SRC_POS[label], C_POS[label])
    return [pack_elems([e[k] for e in elems], pos[k]) for k in range(3)]


def pack_elems(elems, positions):
    word = 0
    for e, (lsb, width) in zip(elems, positions):
        word |= (e & ((1 << width) - 1)) << lsb
    return word


# ---------------------------------------------------------------------------
# SoftFloat wrappers
# ---------------------------------------------------------------------------
_SF_TYPES = {64: sf.Float64, 32: sf.Float32, 16: sf.Float16}
_SF_FMA = {64: sf.f64_mul_add, 32: sf.f32_mul_add, 16: sf.f16_mul_add}
_SF_MUL = {64: sf.f64_mul, 32: sf.f32_mul, 16: sf.f16_mul}


def _sf_val(width, bits):
    return _SF_TYPES[width].from_bytes(bits.to_bytes(width // 8, "big"))


def _sf_bits(val):
    return int.from_bytes(val.to_bytes(), "big")


def softfloat_fma(width, a, b, c, rm, neg_prod, neg_add, no_add):
    """SoftFloat fused multiply-add (or multiply) on raw bits; returns (bits, flags)."""
    sign = 1 << (width - 1)
    if neg_prod:
        a ^= sign
    if neg_add:
        c ^= sign
    sf.set_rounding_mode(_SF_RM[rm])
    sf.set_exception_flags(0)
    if no_add:
        r = _SF_MUL[width](_sf_val(width, a), _sf_val(width, b))
    else:
        r = _SF_FMA[width](_sf_val(width, a), _sf_val(width, b), _sf_val(width, c))
    return _sf_bits(r), int(sf.get_exception_flags())


def softfloat_widen_fp16(a, b, c, rm, neg_prod, neg_add, no_add):
    """FP16 a and b, FP32 c and result: f32_mul_add of f16_to_f32(a), f16_to_f32(b)
    and c. f16_to_f32 raises invalid for a signaling NaN (and quiets it), so
    the union of the flags raises invalid once, as the one fused operation."""
    sf.set_rounding_mode(_SF_RM[rm])
    sf.set_exception_flags(0)
    fa = _sf_bits(sf.f16_to_f32(_sf_val(16, a)))
    fb = _sf_bits(sf.f16_to_f32(_sf_val(16, b)))
    conv_flags = int(sf.get_exception_flags())
    bits, flags = softfloat_fma(32, fa, fb, c, rm, neg_prod, neg_add, no_add)
    return bits, flags | conv_flags


def softfloat_widen_bf16(a, b, c, rm, neg_prod, neg_add, no_add):
    """BF16 a and b, FP32 c and result: a BF16 value is exactly the FP32 value
    of its bits shifted left by 16 (a signaling NaN stays signaling, so
    f32_mul_add raises invalid for it)."""
    return softfloat_fma(32, a << 16, b << 16, c, rm, neg_prod, neg_add, no_add)


_WIDEN_NP = {"W_FP16": (np.float16, xf.FP16), "W_BF16": (ml_dtypes.bfloat16, xf.BF16)}


def widen_exact_value(label, a, b, c, neg_prod, neg_add, no_add):
    """Exact value of a finite widening result from numpy / ml-dtypes conversions
    of the sources, or None where an operand is special or the sum is zero."""
    dtype, src = _WIDEN_NP[label]
    for x in (a, b):
        if src.fields(x)[1] == src.exp_max:
            return None
    if not no_add and xf.FP32.fields(c)[1] == xf.FP32.exp_max:
        return None
    va = xf.Fraction(float(np.array([a], dtype=np.uint16).view(dtype)[0]))
    vb = xf.Fraction(float(np.array([b], dtype=np.uint16).view(dtype)[0]))
    total = -(va * vb) if neg_prod else va * vb
    if not no_add:
        vc = xf.Fraction(float(np.array([c], dtype=np.uint32).view(np.float32)[0]))
        total += -vc if neg_add else vc
    return total if total != 0 else None


def numpy_f32_rne(value):
    """numpy round-to-nearest-even FP32 bits of a nonzero exact Fraction."""
    f = np.float64(_round_to_odd_f64(value))
    with np.errstate(over="ignore"):
        return int(np.array([f]).astype(np.float32).view(np.uint32)[0])


def widen_fma(label, a, b, c, rm, neg_prod, neg_add, no_add):
    """Widening expected value: SoftFloat, cross-checked in round to nearest even."""
    if label == "W_FP16":
        bits, flags = softfloat_widen_fp16(a, b, c, rm, neg_prod, neg_add, no_add)
    else:
        bits, flags = softfloat_widen_bf16(a, b, c, rm, neg_prod, neg_add, no_add)
    if rm == xf.RNE:
        value = widen_exact_value(label, a, b, c, neg_prod, neg_add, no_add)
        if value is not None:
            other = numpy_f32_rne(value)
            if other != bits:
                raise ModelError(
                    f"{label} RNE a={a:04x} b={b:04x} c={c:08x}: SoftFloat {bits:08x}, "
                    f"{'ml-dtypes' if label == 'W_BF16' else 'numpy'} {other:08x}"
                )
    return bits, flags


# ---------------------------------------------------------------------------
# BF16
# ---------------------------------------------------------------------------
def _round_to_odd_f64(value):
    """Round a nonzero Fraction to float64 with round-to-odd (sticky in the LSB).

    Rounding to odd at 53 bits followed by one round-to-nearest-even to 8 bits
    gives the correctly rounded 8-bit result, so the ml-dtypes conversion that
    follows is a single rounding of the exact value.
    """
    f = float(value)  # correctly rounded (nearest even)
    if xf.Fraction(f) == value:
        return f
    if abs(xf.Fraction(f)) > abs(value):
        f = math.nextafter(f, 0.0)
    (u,) = struct.unpack("<Q", struct.pack("<d", f))
    (f,) = struct.unpack("<d", struct.pack("<Q", u | 1))
    return f


def mldtypes_bf16_rne(value):
    """ml-dtypes round-to-nearest-even BF16 bits of a nonzero exact Fraction."""
    f = np.float64(_round_to_odd_f64(value))
    with np.errstate(over="ignore"):
        return int(f.astype(ml_dtypes.bfloat16).view(np.uint16))


def bf16_exact_value(a, b, c, neg_prod, neg_add, no_add):
    """Exact finite result value, or None where the result is special or zero."""
    fmt = xf.BF16
    ops = (a, b) if no_add else (a, b, c)
    for x in ops:
        _, e, _ = fmt.fields(x)
        if e == fmt.exp_max:
            return None
    prod = fmt.value(a) * fmt.value(b)
    if neg_prod:
        prod = -prod
    if no_add:
        total = prod
    else:
        cv = fmt.value(c)
        total = prod + (-cv if neg_add else cv)
    return total if total != 0 else None


def bf16_fma(a, b, c, rm, neg_prod, neg_add, no_add):
    """BF16 expected value: ml-dtypes for RNE results, the exact model otherwise."""
    bits, flags = xf.fma(xf.BF16, a, b, c, rm, neg_prod, neg_add, no_add)
    if rm == xf.RNE:
        value = bf16_exact_value(a, b, c, neg_prod, neg_add, no_add)
        if value is not None:
            ref = mldtypes_bf16_rne(value)
            if ref != bits:
                raise ModelError(
                    f"BF16 RNE a={a:04x} b={b:04x} c={c:04x}: exact model {bits:04x}, "
                    f"ml-dtypes {ref:04x}"
                )
            bits = ref
    return bits, flags


# ---------------------------------------------------------------------------
# Element and lane-word models
# ---------------------------------------------------------------------------
def element_fma(label, a, b, c, rm, neg_prod, neg_add, no_add):
    """Expected (result bits, flags) of one element triple of a format label."""
    if label == "FP64":
        return softfloat_fma(64, a, b, c, rm, neg_prod, neg_add, no_add)
    if label == "FP32":
        return softfloat_fma(32, a, b, c, rm, neg_prod, neg_add, no_add)
    if label == "FP16":
        return softfloat_fma(16, a, b, c, rm, neg_prod, neg_add, no_add)
    if label == "BF16":
        return bf16_fma(a, b, c, rm, neg_prod, neg_add, no_add)
    if label in ("W_FP16", "W_BF16"):
        return widen_fma(label, a, b, c, rm, neg_prod, neg_add, no_add)
    raise ValueError(label)


def lane_expected(label, rm, neg_prod, neg_add, no_add, a_word, b_word, c_word):
    """Expected (result word, [flags element 0, flags element 1]) of a lane word."""
    res = 0
    flags = [0, 0]
    for i, (spos, cpos, rpos) in enumerate(zip(SRC_POS[label], C_POS[label], RES_POS[label])):
        bits, fl = element_fma(
            label,
            get_elem(a_word, spos),
            get_elem(b_word, spos),
            get_elem(c_word, cpos),
            rm,
            neg_prod,
            neg_add,
            no_add,
        )
        res |= bits << rpos[0]
        flags[i] = fl
    return res, flags
