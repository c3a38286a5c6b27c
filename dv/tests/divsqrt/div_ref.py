"""Packing and expected results of one ogv_div_lane operation.

Packing (the lane's port description): FP64 uses the whole 64-bit word and
half 0 of the flags; a 32-bit-format operation (FP32, FP16, BF16) carries two
independent elements, half h in bits [32h+31:32h] (FP32) or [32h+15:32h]
(FP16, BF16; the upper 16 bits of each half are ignored on input and zero on
output). An inactive half gives a zero result field and zero flags.

Expected element values come from the reference model's division and square
root (dv/model/divsqrt_arith: softfloatpy for FP64, FP32 and FP16; the exact
path for BF16, cross-checked against ml-dtypes in round-to-nearest-even).
"""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from model import consts as C  # noqa: E402
from model import divsqrt_arith as D  # noqa: E402

FMT_NAMES = C.FMT_NAMES
RM_NAMES = C.RM_NAMES
OPS = ("div", "sqrt")
ELEM_W = {C.FP64: 64, C.FP32: 32, C.FP16: 16, C.BF16: 16}
FLAG_W = 5
MASK64 = (1 << 64) - 1


def halves(fmt):
    """Element positions (half indices) a format uses."""
    return (0,) if fmt == C.FP64 else (0, 1)


def elem(word, fmt, h):
    """Element h of a packed 64-bit word."""
    if fmt == C.FP64:
        return word & MASK64
    return (word >> (32 * h)) & ((1 << ELEM_W[fmt]) - 1)


def pack(elems, fmt, junk=0):
    """Pack elements {half: bits} into a word; junk fills every bit the lane
    must ignore (upper bits of a 16-bit half, inactive halves)."""
    if fmt == C.FP64:
        return elems[0] & MASK64
    w = ELEM_W[fmt]
    word = junk & MASK64
    for h, v in elems.items():
        word &= ~(((1 << w) - 1) << (32 * h)) & MASK64
        word |= (v & ((1 << w) - 1)) << (32 * h)
    return word


def element_result(fmt, sqrt, rm, x, y):
    """(bits, flags) of one element."""
    if sqrt:
        return D.sqrt(fmt, x, rm)
    return D.div(fmt, x, y, rm)


def expected(fmt, sqrt, rm, act, x_word, y_word):
    """(res word, (flags half 0, flags half 1)) the lane must produce."""
    res = 0
    flags = [0, 0]
    for h in halves(fmt):
        if not (act >> h) & 1:
            continue
        r, fl = element_result(fmt, sqrt, rm, elem(x_word, fmt, h), elem(y_word, fmt, h))
        res |= r << (0 if fmt == C.FP64 else 32 * h)
        flags[h] = fl
    return res, tuple(flags)


def label(fmt, sqrt):
    return f"{FMT_NAMES[fmt]}.{OPS[int(sqrt)]}"


LABELS = [label(f, s) for f in (C.FP64, C.FP32, C.FP16, C.BF16) for s in (False, True)]
