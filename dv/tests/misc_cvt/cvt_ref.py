"""Packing and expected results of one ogv_misc_cvt input.

Packing (the converter's port description): slot 0 holds a 64-bit type
(FP64, int64, uint64) in the whole word, a 32-bit type in bits [31:0], a
16-bit type (FP16, BF16) in bits [15:0]. Slot 1 is used only when both the
source and the destination type are 16- or 32-bit types: bits [63:32] with
the same packing inside. Bits above an element are ignored on input and zero
on output; an inactive slot gives a zero result and zero flags.

FP8 side (``f8_i`` {en, fmt, sat}, the converter's port description): with
en set, the type field that is FP64 names an FP8 element of format fmt (0
E4M3, 1 E5M2) in bits [7:0] of the slot; the pairs are FP8 to FP32, FP16 or
BF16 and FP32, FP16 or BF16 to FP8, both slots used. With en clear, fmt and
sat are ignored.

Expected values come from the reference model's conversions
(dv/model/cvt_arith: softfloatpy for FP64, FP32, FP16 and the integer
types; the exact path for BF16, cross-checked; FP8 through the model's FP8
part, cvt_arith.cvt8, round to nearest cross-checked against ml-dtypes).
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
F8_NAMES = ["E4M3", "E5M2"]
F8_OTHER = (C.T_FP32, C.T_FP16, C.T_BF16)
# (stype, dtype) of the FP8 conversions; 0 (FP64) is the FP8 side
PAIRS8 = [(0, t) for t in F8_OTHER] + [(t, 0) for t in F8_OTHER]
NO_F8 = (0, 0, 0)  # f8_i {en, fmt, sat}


def width(t, f8=NO_F8):
    return 8 if f8[0] and t == C.T_FP64 else WIDTH[t]


def two_slots(stype, dtype, f8=NO_F8):
    return width(stype, f8) <= 32 and width(dtype, f8) <= 32


def slots(stype, dtype, f8=NO_F8):
    return (0, 1) if two_slots(stype, dtype, f8) else (0,)


def elem(word, t, slot, f8=NO_F8):
    return (word >> (32 * slot)) & ((1 << width(t, f8)) - 1)


def pack(elems, t, junk=0, f8=NO_F8):
    """Word of {slot: bits} of type t; junk fills every other bit."""
    w = width(t, f8)
    word = junk & MASK64
    for s, v in elems.items():
        word &= ~(((1 << w) - 1) << (32 * s)) & MASK64
        word |= (v & ((1 << w) - 1)) << (32 * s)
    return word


def expected(stype, dtype, rm, act, src, f8=NO_F8):
    """(res word, (flags slot 0, flags slot 1))."""
    res = 0
    flags = [0, 0]
    for s in slots(stype, dtype, f8):
        if (act >> s) & 1:
            if f8[0]:
                r, fl = V.cvt8(stype, dtype, elem(src, stype, s, f8), rm, f8[1], f8[2])
            else:
                r, fl = V.cvt(stype, dtype, elem(src, stype, s), rm)
            res |= r << (32 * s)
            flags[s] = fl
    return res, tuple(flags)


def type_name(t, f8=NO_F8):
    return F8_NAMES[f8[1]] if f8[0] and t == C.T_FP64 else TYPE_NAMES[t]


def label(stype, dtype, f8=NO_F8):
    """Pair name; a narrowing to FP8 with SAT set ends in /S."""
    sat = "/S" if f8[0] and f8[2] and dtype == C.T_FP64 else ""
    return f"{type_name(stype, f8)}->{type_name(dtype, f8)}{sat}"
