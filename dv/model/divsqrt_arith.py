"""Element arithmetic of the DIV class: quotient and square root, one rounding.

FP64, FP32 and FP16 results and flags come from softfloatpy (f64_div,
f32_div, f16_div, f*_sqrt; Berkeley SoftFloat, RISC-V specialization,
tininess after rounding) in every rounding mode. BF16 results and flags come
from the exact path (fractions, the model's own single rounding in fpexact).
In round-to-nearest-even the BF16 result is cross-checked against ml-dtypes:
the operands are exact in float64, the float64 quotient or root is correctly
rounded to 53 bits, and ml-dtypes rounds that once more to BF16. Rounding
twice this way gives the directly rounded result, because for division and
square root a first rounding to at least 2p + 2 bits (p = 8 for BF16) never
changes a round-to-nearest result of p bits; the two BF16 exponent ranges
lie well inside float64's normal range.
"""

import ml_dtypes
import numpy as np

from . import consts as C
from . import fparith as F
from . import fpexact as X


def _bf16_of(value):
    """ml-dtypes' round-to-nearest-even BF16 bits of a float64 value."""
    with np.errstate(all="ignore"):
        arr = np.array([value], dtype=np.float64).astype(ml_dtypes.bfloat16)
    return int(arr.view(np.uint16)[0])


def _f64_of_bf16(bits):
    return float(np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)[0])


def bf16_cross_check(bits, ref_float):
    """Compare an RNE BF16 result with ml-dtypes' rounding of a float64 value;
    a NaN result must be the canonical quiet NaN."""
    if np.isnan(ref_float):
        ok = bits == X.QNAN[C.BF16]
        ref = X.QNAN[C.BF16]
    else:
        ref = _bf16_of(ref_float)
        ok = bits == ref
    if not ok:
        raise F.CrossCheckError(f"BF16 RNE: exact path 0x{bits:04x}, ml-dtypes 0x{ref:04x}")


def div(fmt, x, y, rm, cross_check=True):
    """x / y in format fmt; returns (bits, flags)."""
    if fmt != C.BF16:
        return F.div2(fmt, x, y, rm)
    bits, flags = X.div(fmt, X.decode(fmt, x), X.decode(fmt, y), rm)
    if cross_check and rm == C.RNE:
        with np.errstate(all="ignore"):
            q = np.float64(_f64_of_bf16(x)) / np.float64(_f64_of_bf16(y))
        bf16_cross_check(bits, float(q))
    return bits, flags


def sqrt(fmt, x, rm, cross_check=True):
    """sqrt(x) in format fmt; returns (bits, flags)."""
    if fmt != C.BF16:
        return F.sqrt1(fmt, x, rm)
    bits, flags = X.sqrt(fmt, X.decode(fmt, x), rm)
    if cross_check and rm == C.RNE:
        with np.errstate(all="ignore"):
            r = np.sqrt(np.float64(_f64_of_bf16(x)))
        bf16_cross_check(bits, float(r))
    return bits, flags
