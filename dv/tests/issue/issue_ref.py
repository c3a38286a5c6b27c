"""Reference model of FMA-class instructions on a register file of slots,
written from the programming model (element layout, function table, widening,
tails, flags and traps). Element results and flags come from the project's
reference model arithmetic (dv/model/fparith: Berkeley SoftFloat for FP64,
FP32 and FP16, the exact path cross-checked with ml-dtypes for BF16).
"""

from model import fparith

FMT_FP64, FMT_FP32, FMT_FP16, FMT_BF16 = range(4)
FMT_WIDTH = {FMT_FP64: 64, FMT_FP32: 32, FMT_FP16: 16, FMT_BF16: 16}
(ADD, SUB, RSUB, MUL, MACC, NMACC, MSAC, NMSAC, MADD, NMADD, MSUB, NMSUB) = range(12)
FUNCT_NAMES = ["ADD", "SUB", "RSUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC",
               "MADD", "NMADD", "MSUB", "NMSUB"]
UNIT_FMA = 1


def elem_op(fmt, funct, a, b, d, rm, widen=False):
    """One element of an FMA-class function on raw bits: (result, flags).
    Widening: a and b are 16-bit elements of fmt, d and the result FP32."""
    if widen:
        return fparith.fma_funct_widen(fmt, funct, a, b, d, rm)
    return fparith.fma_funct(fmt, funct, a, b, d, rm)


class RegFile:
    """Slots of BW bits; a register is BPR consecutive slots."""

    def __init__(self, nlanes, bpr=2, nreg=32):
        self.bw = 64 * nlanes
        self.bpr = bpr
        self.slots = [0] * (nreg * bpr)

    def group(self, reg, nbeats):
        v = 0
        for k in range(nbeats):
            v |= self.slots[reg * self.bpr + k] << (self.bw * k)
        return v

    def set_group(self, reg, nbeats, value):
        mask = (1 << self.bw) - 1
        for k in range(nbeats):
            self.slots[reg * self.bpr + k] = (value >> (self.bw * k)) & mask


def execute(rf, ins):
    """Apply one instruction (dict) to rf; returns (flags, trap, elem)."""
    w = FMT_WIDTH[ins["fmt"]]
    dw = 32 if ins["widen"] else w
    mask = (1 << w) - 1
    dmask = (1 << dw) - 1
    gbeats = ins["lmul"] * rf.bpr
    dbeats = gbeats * (2 if ins["widen"] else 1)
    va = rf.group(ins["vs1"], gbeats)
    vb = rf.group(ins["vs2"], gbeats)
    vd = rf.group(ins["vd"], dbeats)
    out = vd
    flags = 0
    trap = False
    elem = 0
    for i in range(ins["vl"]):
        a = ins["scalar"] & mask if ins["vscalar"] else (va >> (w * i)) & mask
        b = (vb >> (w * i)) & mask
        d = (vd >> (dw * i)) & dmask
        r, f = elem_op(ins["fmt"], ins["funct"], a, b, d, ins["rm"], ins["widen"])
        out = (out & ~(dmask << (dw * i))) | (r << (dw * i))
        flags |= f
        if not trap and (f & ins["trap_en"]):
            trap = True
            elem = i
    rf.set_group(ins["vd"], dbeats, out)
    return flags, trap, elem


def beats(vl, width, bw):
    """Beats touched: ceil(vl * width / bw)."""
    return (vl * width + bw - 1) // bw
