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

Legality and the exact semantics follow the programming model and the misc
and convert pipe chapter (MVFS reads element 0 of ``b`` whatever VL is).
"""

from . import consts as C
from . import cvt_arith as V
from . import fparith as F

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
    def illegal(funct, vscal, stype, dtype, sew, lmul=1, vd=0, vs2=0):
        """Reason the command is illegal for class-specific reasons, or None.
        CVT: two integer types, a STYPE whose width is not SEW, a destination
        group of more than 8 registers, or a destination group overlapping
        the source group when the widths differ (the two groups overlap when
        VD and VS2 fall in one aligned group of the larger size)."""
        if funct not in FUNCT_NAMES:
            return "MISC function"
        if vscal and funct > C.FLE and funct != C.MVVF:
            return "VSCALAR"
        if funct == C.CVT:
            if C.TYPE_WIDTH[stype] != sew:
                return "CVT source width != SEW"
            if not V.is_fp(stype) and not V.is_fp(dtype):
                return "CVT integer to integer"
            dw = C.TYPE_WIDTH[dtype]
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
    def dst_width(funct, dtype, sew):
        return C.TYPE_WIDTH[dtype] if funct == C.CVT else sew

    @staticmethod
    def elem(funct, fmt, a, b, rm, stype, dtype, sew):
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
        return V.cvt(stype, dtype, b, rm)
