"""DIV class of the reference model (programming model, DIV class).

Functions: 0 DIV ``d = b / a``, 1 RDIV ``d = a / b``, 2 SQRT ``d = sqrt(b)``,
where ``a`` is the VS1 element or, with VSCALAR, the FP scalar beat
broadcast to every element, and ``b`` the VS2 element. SQRT reads only VS2
and takes no scalar (VSCALAR is illegal). Every element is rounded once in
the instruction's rounding mode; flags per element are SoftFloat's RISC-V
behaviour (DZ for a finite non-zero dividend over zero, NV for 0/0, inf/inf,
the root of a negative non-zero value and any signaling NaN).

The model's instruction loop (model.py) asks this class which operands are
read and for each element's result and flags.
"""

from . import consts as C
from . import divsqrt_arith as D

FUNCT_NAMES = {C.DIV: "DIV", C.RDIV: "RDIV", C.SQRT: "SQRT"}


class DivClass:
    """Operand usage, legality and element results of the DIV class."""

    functs = tuple(FUNCT_NAMES)

    @staticmethod
    def scalar_beats(funct, vscal):
        """Scalar beats of the frame, or None when the function is not listed."""
        if funct in (C.DIV, C.RDIV):
            return vscal
        return 0 if funct == C.SQRT else None

    @staticmethod
    def illegal(funct, vscal):
        """Reason the command is illegal for class-specific reasons, or None."""
        if funct not in FUNCT_NAMES:
            return "DIV function"
        if vscal and funct == C.SQRT:
            return "VSCALAR on SQRT"
        return None

    @staticmethod
    def reads_vs1(funct, vscal):
        return funct != C.SQRT and not vscal

    @staticmethod
    def elem(funct, fmt, a, b, rm):
        """Result bits and flags of one element."""
        if funct == C.DIV:
            return D.div(fmt, b, a, rm)
        if funct == C.RDIV:
            return D.div(fmt, a, b, rm)
        return D.sqrt(fmt, b, rm)
