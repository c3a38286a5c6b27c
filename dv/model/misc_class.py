"""MISC class of the reference model (programming model, MISC class).

``a`` is the VS1 element or, with VSCALAR, the FP scalar beat broadcast to
every element; ``b`` is the VS2 element; elements are ``SEW`` wide except for
CVT, which reads elements of the source type's width (``SEW``) and writes
elements of the destination type's width into a group of
``LMUL x dst_width / SEW`` registers (at least one).

0 MIN, 1 MAX: IEEE 754-2019 minimumNumber / maximumNumber of ``b`` and ``a``
  (a quiet NaN operand loses, -0 < +0, two NaNs give the canonical NaN, NV
  on a signaling NaN operand).
2 SGNJ, 3 SGNJN, 4 SGNJX: ``b`` with the sign of ``a``, its inverse, or the
  exclusive or of both signs; no flags, NaNs kept as they are.
5 FEQ (quiet: NV only for a signaling NaN), 6 FLT, 7 FLE (signaling: NV for
  any NaN): all ones when ``b op a`` holds, else zero.
8 CLASS: 10-bit class mask of ``b``, zero-extended to ``SEW``.
9 MVVF: the scalar (low ``SEW`` bits of its beat) in every element.
10 MVVV: ``d = b``.
11 MVFS: no destination; the response result is element 0 of ``b``,
  zero-extended to 64 bits.
12 CVT: ``b`` converted from STYPE to DTYPE (cvt_arith); FMT is not used.
  With F8CVT (bit 46) one side is FP8 (format F8A, bit 44: 0 E4M3, 1 E5M2)
  and its type field is zero: widening FP8 to FP32, FP16 or BF16 (STYPE 0,
  SEW 8) or narrowing FP32, FP16 or BF16 to FP8 (DTYPE 0, SEW the source
  width), SAT (bit 47) selecting OFP8's saturation on narrowing (fp8.py).

Legality and the exact semantics follow the programming model and the misc
and convert pipe chapter (MVFS reads element 0 of ``b`` whatever VL is).
"""

from dataclasses import dataclass

from . import consts as C
from . import cvt_arith as V
from . import fparith as F

# FP8 command bits of the MISC class (programming model, Command word)
F8A_BIT, F8B_BIT, F8CVT_BIT, SAT_BIT = 44, 45, 46, 47
# bits 47:40 that the MISC class may set (F8A, F8CVT, SAT); F8B and 43:40 stay
# reserved
F8_FIELDS = (1 << (F8A_BIT - 40)) | (1 << (F8CVT_BIT - 40)) | (1 << (SAT_BIT - 40))
F8_TYPES = (C.T_FP32, C.T_FP16, C.T_BF16)  # the other side of an FP8 conversion


@dataclass(frozen=True)
class F8Fields:
    """FP8 command bits of a MISC command word."""
    f8a: int = 0
    f8b: int = 0
    f8cvt: int = 0
    sat: int = 0

    @staticmethod
    def of(w):
        return F8Fields(f8a=(w >> F8A_BIT) & 1, f8b=(w >> F8B_BIT) & 1,
                        f8cvt=(w >> F8CVT_BIT) & 1, sat=(w >> SAT_BIT) & 1)


NO_F8 = F8Fields()


def f8_bits(f8a=0, f8cvt=1, sat=0, f8b=0):
    """The FP8 bits to OR into a command word (encode.misc builds the rest)."""
    return (f8a << F8A_BIT) | (f8b << F8B_BIT) | (f8cvt << F8CVT_BIT) | (sat << SAT_BIT)

FUNCT_NAMES = {C.MIN: "MIN", C.MAX: "MAX", C.SGNJ: "SGNJ", C.SGNJN: "SGNJN",
               C.SGNJX: "SGNJX", C.FEQ: "FEQ", C.FLT: "FLT", C.FLE: "FLE",
               C.CLASS: "CLASS", C.MVVF: "MVVF", C.MVVV: "MVVV", C.MVFS: "MVFS",
               C.CVT: "CVT"}


class MiscClass:
    """Operand usage, legality and element results of the MISC class."""

    functs = tuple(FUNCT_NAMES)

    @staticmethod
    def scalar_beats(funct, vscal):
        if funct <= C.FLE:
            return vscal
        if funct == C.MVVF:
            return 1
        return 0 if funct <= C.CVT else None

    @staticmethod
    def checks_fmt(funct):
        """FMT must match SEW for every function but CVT (CVT uses STYPE)."""
        return funct != C.CVT

    @staticmethod
    def widths(funct, stype, dtype, sew, f8=NO_F8):
        """(source width, destination width) of the elements; the source width
        is SEW for every function."""
        if funct != C.CVT:
            return sew, sew
        if f8.f8cvt:
            return sew, 8 if stype else C.TYPE_WIDTH[dtype]
        return sew, C.TYPE_WIDTH[dtype]

    @staticmethod
    def f8_illegal(funct, stype, dtype, sew, f8):
        """Reason the FP8 bits make the command illegal, or None (programming
        model, FP8 conversions; misc and convert pipe chapter, FP8
        conversions): F8B on any MISC command; F8A, SAT or F8CVT on a function
        other than CVT; F8A or SAT without F8CVT; with F8CVT, both type fields
        non-zero, FP64 or an integer type on the other side (both fields zero
        included), SAT on a widening conversion, or a SEW that does not match
        the source (8 for an FP8 source)."""
        if f8.f8b:
            return "F8B on a MISC command"
        if funct != C.CVT:
            if f8.f8a or f8.f8cvt or f8.sat:
                return "FP8 bits on a MISC function other than CVT"
            return None
        if not f8.f8cvt:
            if f8.f8a or f8.sat:
                return "F8A or SAT without F8CVT"
            return None
        if stype and dtype:
            return "F8CVT with both type fields non-zero"
        other = stype or dtype
        if other not in F8_TYPES:
            return "F8CVT with FP64 or an integer type on the other side"
        if stype == 0:
            if f8.sat:
                return "SAT on a widening FP8 conversion"
            if sew != 8:
                return "FP8 source with SEW other than 8"
        elif C.TYPE_WIDTH[stype] != sew:
            return "CVT source width != SEW"
        return None

    @staticmethod
    def illegal(funct, vscal, stype, dtype, sew, lmul=1, vd=0, vs2=0, f8=NO_F8):
        """Reason the command is illegal for class-specific reasons, or None.
        CVT: two integer types, a STYPE whose width is not SEW, a destination
        group of more than 8 registers, or a destination group overlapping
        the source group when the widths differ (the two groups overlap when
        VD and VS2 fall in one aligned group of the larger size). The FP8
        bits: f8_illegal."""
        if funct not in FUNCT_NAMES:
            return "MISC function"
        if vscal and funct > C.FLE and funct != C.MVVF:
            return "VSCALAR"
        why = MiscClass.f8_illegal(funct, stype, dtype, sew, f8)
        if why:
            return why
        if funct == C.CVT:
            if not f8.f8cvt and C.TYPE_WIDTH[stype] != sew:
                return "CVT source width != SEW"
            if not V.is_fp(stype) and not V.is_fp(dtype):
                return "CVT integer to integer"
            _, dw = MiscClass.widths(funct, stype, dtype, sew, f8)
            dst_regs = max(1, lmul * dw // sew)
            if dst_regs > 8:
                return "CVT destination group above 8 registers"
            big = max(dst_regs, lmul)
            if dw != sew and vd // big == vs2 // big:
                return "CVT destination overlaps the source group"
        return None

    @staticmethod
    def reads_vs1(funct, vscal):
        return funct <= C.FLE and not vscal

    @staticmethod
    def reads_vs2(funct):
        return funct != C.MVVF

    @staticmethod
    def writes_vd(funct):
        return funct != C.MVFS

    @staticmethod
    def scalar_operand(funct, vscal):
        """True when ``a`` is the scalar beat."""
        return bool(vscal) or funct == C.MVVF

    @staticmethod
    def dst_width(funct, dtype, sew, f8=NO_F8, stype=0):
        return MiscClass.widths(funct, stype, dtype, sew, f8)[1]

    @staticmethod
    def dst_regs(funct, stype, dtype, sew, lmul, f8=NO_F8):
        """Registers of the destination group (at least one)."""
        return max(1, lmul * MiscClass.dst_width(funct, dtype, sew, f8, stype) // sew)

    @staticmethod
    def elem(funct, fmt, a, b, rm, stype, dtype, sew, f8=NO_F8):
        """Result bits and flags of one element (SEW-wide a and b, except CVT)."""
        ones = (1 << sew) - 1
        sign = 1 << (sew - 1)
        if funct in (C.MIN, C.MAX):
            return F.minmax(fmt, funct == C.MAX, b, a)
        if funct == C.SGNJ:
            return (b & ~sign & ones) | (a & sign), 0
        if funct == C.SGNJN:
            return (b & ~sign & ones) | (~a & sign), 0
        if funct == C.SGNJX:
            return (b ^ (a & sign)) & ones, 0
        if funct in (C.FEQ, C.FLT, C.FLE):
            t, fl = F.compare(fmt, funct, b, a)
            return (ones if t else 0), fl
        if funct == C.CLASS:
            return F.classify(fmt, b), 0
        if funct == C.MVVF:
            return a & ones, 0
        if funct == C.MVVV:
            return b, 0
        if funct == C.MVFS:
            return 0, 0
        if f8.f8cvt:
            return V.cvt8(stype, dtype, b, rm, f8.f8a, f8.sat)
        return V.cvt(stype, dtype, b, rm)
