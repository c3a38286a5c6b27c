"""Element arithmetic of the model.

FP64, FP32 and FP16 results and flags come from softfloatpy (Berkeley SoftFloat,
RISC-V specialization, tininess after rounding). BF16 results come from the
exact path in fpexact; round-to-nearest-even BF16 results are cross-checked
against ml-dtypes wherever the exact result is a float64 value. Every NaN
result is replaced by the canonical quiet NaN of its format.
"""

from fractions import Fraction

import ml_dtypes
import numpy as np
import softfloatpy as sf

from . import consts as C
from . import fpexact as X

_RM = {C.RNE: sf.RoundingMode.NEAR_EVEN, C.RTZ: sf.RoundingMode.MIN_MAG,
       C.RDN: sf.RoundingMode.MIN, C.RUP: sf.RoundingMode.MAX,
       C.RMM: sf.RoundingMode.NEAR_MAX_MAG}

_CLS = {C.FP64: sf.Float64, C.FP32: sf.Float32, C.FP16: sf.Float16}
_NBYTES = {C.FP64: 8, C.FP32: 4, C.FP16: 2, C.BF16: 2}
_PFX = {C.FP64: "f64", C.FP32: "f32", C.FP16: "f16"}

sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)


class CrossCheckError(AssertionError):
    """The two independent BF16 paths disagree (a model defect)."""


def _sf(fmt, bits):
    return _CLS[fmt].from_bytes(int(bits).to_bytes(_NBYTES[fmt], "big"))


def _bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def is_nan(fmt, bits):
    return X.decode(fmt, bits).kind == "nan"


def canon(fmt, bits):
    return X.QNAN[fmt] if is_nan(fmt, bits) else bits


def neg(fmt, bits):
    return bits ^ (1 << (C.FMT_WIDTH[fmt] - 1))


def _run(fmt, fn, args, rm, out_fmt=None):
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_rounding_mode(_RM[rm])
    sf.set_exception_flags(0)
    r = fn(*[_sf(fmt, a) for a in args])
    flags = int(sf.get_exception_flags()) & 0x1F
    return canon(fmt if out_fmt is None else out_fmt, _bits(r)), flags


def _bf16_check(bits, exact_fn, rm):
    """Cross-check an RNE BF16 result against ml-dtypes (float64 -> bfloat16,
    one rounding) when the exact result is a finite non-zero float64 value."""
    if rm != C.RNE:
        return
    exact = exact_fn()
    if exact is None or exact == 0:
        return
    f = float(exact)
    if Fraction(f) != exact:
        return
    with np.errstate(over="ignore"):
        ref = int(np.array([f], dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
    if ref != bits:
        raise CrossCheckError(f"BF16 RNE: exact path 0x{bits:04x}, ml-dtypes 0x{ref:04x}")


def _exact_of(*terms):
    def fn():
        try:
            return terms[0]()
        except (ValueError, TypeError):
            return None
    return fn


def fma3(fmt, x, y, z, rm):
    """Fused x * y + z, one rounding."""
    if fmt == C.BF16:
        vx, vy, vz = (X.decode(fmt, v) for v in (x, y, z))
        bits, fl = X.fma(fmt, vx, vy, vz, rm)
        if all(v.kind == "fin" for v in (vx, vy, vz)):
            _bf16_check(bits, lambda: X._signed(vx) * X._signed(vy) + X._signed(vz), rm)
        return bits, fl
    return _run(fmt, getattr(sf, _PFX[fmt] + "_mul_add"), (x, y, z), rm)


def add2(fmt, x, y, rm):
    if fmt == C.BF16:
        vx, vy = X.decode(fmt, x), X.decode(fmt, y)
        bits, fl = X.add(fmt, vx, vy, rm)
        if vx.kind == "fin" and vy.kind == "fin":
            _bf16_check(bits, lambda: X._signed(vx) + X._signed(vy), rm)
        return bits, fl
    return _run(fmt, getattr(sf, _PFX[fmt] + "_add"), (x, y), rm)


def sub2(fmt, x, y, rm):
    """x - y."""
    return add2(fmt, x, neg(fmt, y), rm)


def mul2(fmt, x, y, rm):
    if fmt == C.BF16:
        vx, vy = X.decode(fmt, x), X.decode(fmt, y)
        bits, fl = X.mul(fmt, vx, vy, rm)
        if vx.kind == "fin" and vy.kind == "fin":
            _bf16_check(bits, lambda: X._signed(vx) * X._signed(vy), rm)
        return bits, fl
    return _run(fmt, getattr(sf, _PFX[fmt] + "_mul"), (x, y), rm)


def div2(fmt, x, y, rm):
    """x / y."""
    if fmt == C.BF16:
        return X.div(fmt, X.decode(fmt, x), X.decode(fmt, y), rm)
    return _run(fmt, getattr(sf, _PFX[fmt] + "_div"), (x, y), rm)


def sqrt1(fmt, x, rm):
    if fmt == C.BF16:
        return X.sqrt(fmt, X.decode(fmt, x), rm)
    return _run(fmt, getattr(sf, _PFX[fmt] + "_sqrt"), (x,), rm)


def fma_funct(fmt, funct, a, b, d, rm):
    """One element of an FMA-class function (a = vs1 or scalar, b = vs2, d = vd)."""
    n = lambda v: neg(fmt, v)  # noqa: E731
    if funct == C.ADD:
        return add2(fmt, b, a, rm)
    if funct == C.SUB:
        return sub2(fmt, b, a, rm)
    if funct == C.RSUB:
        return sub2(fmt, a, b, rm)
    if funct == C.MUL:
        return mul2(fmt, b, a, rm)
    table = {C.MACC: (a, b, d), C.NMACC: (n(a), b, n(d)), C.MSAC: (a, b, n(d)),
             C.NMSAC: (n(a), b, d), C.MADD: (a, d, b), C.NMADD: (n(a), d, n(b)),
             C.MSUB: (a, d, n(b)), C.NMSUB: (n(a), d, b)}
    x, y, z = table[funct]
    return fma3(fmt, x, y, z, rm)


def widen_to_f32(fmt, bits):
    """Exact FP16/BF16 -> FP32 conversion (flags: NV for a signaling NaN)."""
    if fmt == C.BF16:
        return (bits & 0xFFFF) << 16, 0
    sf.set_exception_flags(0)
    r = sf.f16_to_f32(_sf(C.FP16, bits))
    return _bits(r), int(sf.get_exception_flags()) & 0x1F


def fma_funct_widen(fmt, funct, a, b, d, rm):
    """Widening element: 16-bit a, b; FP32 d and result; one FP32 rounding."""
    a32, fa = widen_to_f32(fmt, a)
    b32, fb = widen_to_f32(fmt, b)
    bits, fl = fma_funct(C.FP32, funct, a32, b32, d, rm)
    return bits, fl | fa | fb


# --- MISC helpers -----------------------------------------------------------------
def classify(fmt, bits):
    v = X.decode(fmt, bits)
    eb, mb = X.GEOM[fmt]
    exp = (bits >> mb) & ((1 << eb) - 1)
    if v.kind == "nan":
        return 1 << (8 if v.snan else 9)
    if v.kind == "inf":
        return 1 << (0 if v.sign else 7)
    if v.mag == 0:
        return 1 << (3 if v.sign else 4)
    if exp == 0:
        return 1 << (2 if v.sign else 5)
    return 1 << (1 if v.sign else 6)


def _as_cmp(fmt, bits):
    """Exact fraction for ordering (finite or inf)."""
    v = X.decode(fmt, bits)
    if v.kind == "inf":
        return (-1 if v.sign else 1) * Fraction(10) ** 6000
    return X._signed(v)


def compare(fmt, funct, b, a):
    """FEQ (quiet) / FLT / FLE (signaling) of b op a; returns (bool, flags)."""
    vb, va = X.decode(fmt, b), X.decode(fmt, a)
    if vb.kind == "nan" or va.kind == "nan":
        sig = vb.snan or va.snan
        if funct == C.FEQ:
            return False, (C.NV if sig else 0)
        return False, C.NV
    xb, xa = _as_cmp(fmt, b), _as_cmp(fmt, a)
    if funct == C.FEQ:
        return xb == xa, 0
    if funct == C.FLT:
        return xb < xa, 0
    return xb <= xa, 0


def minmax(fmt, is_max, b, a):
    """IEEE 754-2019 minimumNumber / maximumNumber; -0 < +0; NV on a signaling NaN."""
    vb, va = X.decode(fmt, b), X.decode(fmt, a)
    flags = C.NV if (vb.snan and vb.kind == "nan") or (va.snan and va.kind == "nan") else 0
    if vb.kind == "nan" and va.kind == "nan":
        return X.QNAN[fmt], flags
    if vb.kind == "nan":
        return a, flags
    if va.kind == "nan":
        return b, flags
    kb = (_as_cmp(fmt, b), 0 if vb.sign else 1)
    ka = (_as_cmp(fmt, a), 0 if va.sign else 1)
    if is_max:
        return (b if kb >= ka else a), flags
    return (b if kb <= ka else a), flags


def cvt(stype, dtype, bits, rm):
    """Conversion of one element between element types; returns (bits, flags)."""
    fp = {C.T_FP64: C.FP64, C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}
    ints = {C.T_I32: (True, 32), C.T_U32: (False, 32), C.T_I64: (True, 64),
            C.T_U64: (False, 64)}
    if stype in fp:
        sfmt = fp[stype]
        v = X.decode(sfmt, bits)
        if dtype in ints:
            signed, width = ints[dtype]
            return X.to_int(sfmt, v, signed, width, rm)
        dfmt = fp[dtype]
        if sfmt == dfmt:
            if v.kind == "nan":
                return X.QNAN[dfmt], (C.NV if v.snan else 0)
            return bits, 0
        if v.kind == "nan":
            return X.QNAN[dfmt], (C.NV if v.snan else 0)
        if sfmt != C.BF16 and dfmt != C.BF16:
            fn = getattr(sf, f"{_PFX[sfmt]}_to_{_PFX[dfmt]}")
            return _run(sfmt, fn, (bits,), rm, out_fmt=dfmt)
        eb, mb = X.GEOM[dfmt]
        if v.kind == "inf":
            return X.pack_inf(dfmt, v.sign), 0
        if v.mag == 0:
            return v.sign << (eb + mb), 0
        return X.round_value(dfmt, v.sign, v.mag, rm)
    signed, width = ints[stype]
    val = bits & ((1 << width) - 1)
    if signed and val >> (width - 1):
        val -= 1 << width
    if dtype in ints:
        raise ValueError("integer to integer conversion is not a command")
    dfmt = fp[dtype]
    if dfmt == C.BF16:
        return X.from_int(dfmt, val, rm)
    fname = ("i" if signed else "ui") + f"{width}_to_{_PFX[dfmt]}"
    sf.set_rounding_mode(_RM[rm])
    sf.set_exception_flags(0)
    src = (sf.Int32 if width == 32 else sf.Int64) if signed else (
        sf.UInt32 if width == 32 else sf.UInt64)
    r = getattr(sf, fname)(src.from_bytes(val.to_bytes(width // 8, "big", signed=signed)))
    return _bits(r), int(sf.get_exception_flags()) & 0x1F
