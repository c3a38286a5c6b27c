"""Packing and expected results of one ogv_misc_cvt input.

Packing (the converter's port description): slot 0 holds a 64-bit type
(FP64, int64, uint64) in the whole word, a 32-bit type in bits [31:0], a
16-bit type (FP16, BF16) in bits [15:0]. Slot 1 is used only when both the
source and the destination type are 16- or 32-bit types: bits [63:32] with
the same packing inside. Bits above an element are ignored on input and zero
on output; an inactive slot gives a zero result and zero flags.

Expected values come from the reference model's conversions
(dv/model/cvt_arith: softfloatpy for FP64, FP32, FP16 and the integer
types; the exact path for BF16, cross-checked).
"""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from model import consts as C  # noqa: E402
from model import cvt_arith as V  # noqa: E402

TYPE_NAMES = V.TYPE_NAMES
WIDTH = C.TYPE_WIDTH
MASK64 = (1 << 64) - 1
PAIRS = [(s, d) for s in range(8) for d in range(8) if V.is_conversion(s, d)]


def two_slots(stype, dtype):
    return WIDTH[stype] <= 32 and WIDTH[dtype] <= 32


def slots(stype, dtype):
    return (0, 1) if two_slots(stype, dtype) else (0,)


def elem(word, t, slot):
    return (word >> (32 * slot)) & ((1 << WIDTH[t]) - 1)


def pack(elems, t, junk=0):
    """Word of {slot: bits} of type t; junk fills every other bit."""
    w = WIDTH[t]
    word = junk & MASK64
    for s, v in elems.items():
        word &= ~(((1 << w) - 1) << (32 * s)) & MASK64
        word |= (v & ((1 << w) - 1)) << (32 * s)
    return word


def expected(stype, dtype, rm, act, src):
    """(res word, (flags slot 0, flags slot 1))."""
    res = 0
    flags = [0, 0]
    for s in slots(stype, dtype):
        if (act >> s) & 1:
            r, fl = V.cvt(stype, dtype, elem(src, stype, s), rm)
            res |= r << (32 * s)
            flags[s] = fl
    return res, tuple(flags)


def label(stype, dtype):
    return f"{TYPE_NAMES[stype]}->{TYPE_NAMES[dtype]}"
