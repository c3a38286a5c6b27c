"""Reference model of FMA-class instructions on a register file of slots,
written from the programming model (element layout, function table, tails,
flags and traps). Element results and flags come from Berkeley SoftFloat
(softfloatpy); BF16 is not modelled here.
"""

import softfloatpy as sf

FMT_FP64, FMT_FP32, FMT_FP16, FMT_BF16 = range(4)
FMT_WIDTH = {FMT_FP64: 64, FMT_FP32: 32, FMT_FP16: 16}
(ADD, SUB, RSUB, MUL, MACC, NMACC, MSAC, NMSAC, MADD, NMADD, MSUB, NMSUB) = range(12)
FUNCT_NAMES = ["ADD", "SUB", "RSUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC",
               "MADD", "NMADD", "MSUB", "NMSUB"]
UNIT_FMA = 1

_SF_RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
          sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
_TYPES = {64: sf.Float64, 32: sf.Float32, 16: sf.Float16}
_FN = {
    64: (sf.f64_add, sf.f64_sub, sf.f64_mul, sf.f64_mul_add),
    32: (sf.f32_add, sf.f32_sub, sf.f32_mul, sf.f32_mul_add),
    16: (sf.f16_add, sf.f16_sub, sf.f16_mul, sf.f16_mul_add),
}


def _val(w, bits):
    return _TYPES[w].from_bytes(bits.to_bytes(w // 8, "big"))


def _bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def elem_op(w, funct, a, b, d, rm):
    """One element of an FMA-class function on raw bits: (result, flags)."""
    add, sub, mul, fma = _FN[w]
    sign = 1 << (w - 1)
    sf.set_rounding_mode(_SF_RM[rm])
    sf.set_exception_flags(0)
    va, vb, vd = _val(w, a), _val(w, b), _val(w, d)
    if funct == ADD:
        r = add(vb, va)
    elif funct == SUB:
        r = sub(vb, va)
    elif funct == RSUB:
        r = sub(va, vb)
    elif funct == MUL:
        r = mul(vb, va)
    elif funct in (MACC, NMACC, MSAC, NMSAC):
        na = a ^ sign if funct in (NMACC, NMSAC) else a
        nd = d ^ sign if funct in (NMACC, MSAC) else d
        r = fma(_val(w, na), vb, _val(w, nd))
    else:
        na = a ^ sign if funct in (NMADD, NMSUB) else a
        nb = b ^ sign if funct in (NMADD, MSUB) else b
        r = fma(_val(w, na), vd, _val(w, nb))
    return _bits(r), int(sf.get_exception_flags())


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
        r, f = elem_op(w, ins["funct"], a, b, d, ins["rm"])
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
