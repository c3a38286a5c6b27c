"""Element conversions of the MISC CVT function, between the element types
FP64, FP32, FP16, BF16, int32, uint32, int64 and uint64.

Conversions among FP64, FP32 and FP16, from these formats to the integer
types and from the integer types to them come from softfloatpy (f*_to_f*,
f*_to_i*/ui* with exact flags, i*/ui*_to_f*; Berkeley SoftFloat, RISC-V
specialization: saturation, NaN to the largest value, canonical NaN) in every
rounding mode. Conversions to or from BF16 come from the exact path (the
model's own single rounding in fpexact) and are cross-checked:

- BF16 to an integer type also through softfloatpy, via the exact widening
  of BF16 to FP32 (every mode);
- BF16 to FP32 or FP64 is exact (both paths must agree bit for bit);
- to BF16 and BF16 to FP16 in round-to-nearest-even against ml-dtypes /
  numpy, from the exact float64 value of the source (integers only when
  they are exact in float64).

A conversion between two equal FP types returns the operand unchanged, a NaN
as the canonical quiet NaN, with NV for a signaling NaN.

FP8 conversions (CVT with F8CVT, cvt8) come from the FP8 part of the model
(fp8.py: bit-field decode, exact widening, one rounding of the exact value in
every mode, with or without saturation). Round-to-nearest results are
cross-checked against ml-dtypes (float8_e4m3fn, float8_e5m2) where its
rules are the specification's: widening of every code that is not a NaN,
in every mode, and round-to-nearest narrowing of every source that is not a
NaN (a NaN result compared as a NaN only, since ml-dtypes keeps the sign),
except where SAT = 1 saturates an overflow or an infinity (ml-dtypes' astype
does not saturate).
"""

import ml_dtypes
import numpy as np
import softfloatpy as sf

from . import consts as C
from . import fp8 as P8
from . import fparith as F
from . import fpexact as X

FP_OF_TYPE = {C.T_FP64: C.FP64, C.T_FP32: C.FP32, C.T_FP16: C.FP16, C.T_BF16: C.BF16}
INT_OF_TYPE = {C.T_I32: (True, 32), C.T_U32: (False, 32), C.T_I64: (True, 64),
               C.T_U64: (False, 64)}
TYPE_NAMES = ["FP64", "FP32", "FP16", "BF16", "I32", "U32", "I64", "U64"]
_SF_INT = {(True, 32): "i32", (False, 32): "ui32", (True, 64): "i64", (False, 64): "ui64"}
_SF_INT_CLS = {(True, 32): sf.Int32, (False, 32): sf.UInt32, (True, 64): sf.Int64,
               (False, 64): sf.UInt64}


def is_fp(t):
    return t in FP_OF_TYPE


def is_conversion(stype, dtype):
    """True when (stype, dtype) is a CVT command: every pair of types except
    integer to integer (a conversion between equal FP types included)."""
    return is_fp(stype) or is_fp(dtype)


def _flags():
    return int(sf.get_exception_flags()) & 0x1F


def _sf_fp_to_int(fmt, bits, signed, width, rm):
    sf.set_exception_flags(0)
    fn = getattr(sf, f"{F._PFX[fmt]}_to_{_SF_INT[(signed, width)]}")
    r = fn(F._sf(fmt, bits), F._RM[rm], True)
    return int.from_bytes(r.to_bytes(), "big"), _flags()


def _sf_int_to_fp(val, signed, width, fmt, rm):
    sf.set_rounding_mode(F._RM[rm])
    sf.set_exception_flags(0)
    src = _SF_INT_CLS[(signed, width)].from_bytes(
        val.to_bytes(width // 8, "big", signed=signed))
    r = getattr(sf, f"{_SF_INT[(signed, width)]}_to_{F._PFX[fmt]}")(src)
    return F._bits(r), _flags()


def _float_of(fmt, bits):
    """Exact float64 value of an FP element (NaN for a NaN)."""
    v = X.decode(fmt, bits)
    if v.kind == "nan":
        return float("nan")
    if v.kind == "inf":
        return float("-inf") if v.sign else float("inf")
    f = float(v.mag)
    return -f if v.sign else f


def _np_round(value, dfmt):
    """numpy / ml-dtypes round-to-nearest-even of a float64 value to dfmt bits."""
    dt = {C.BF16: ml_dtypes.bfloat16, C.FP16: np.float16}[dfmt]
    with np.errstate(all="ignore"):
        arr = np.array([value], dtype=np.float64).astype(dt)
    return int(arr.view(np.uint16)[0])


def _check(bits, ref, what):
    if bits != ref:
        raise F.CrossCheckError(f"{what}: exact path 0x{bits:x}, second path 0x{ref:x}")


def fp_to_fp(sfmt, dfmt, bits, rm, cross_check=True):
    v = X.decode(sfmt, bits)
    if v.kind == "nan":
        return X.QNAN[dfmt], (C.NV if v.snan else 0)
    if sfmt == dfmt:
        return bits, 0
    if sfmt != C.BF16 and dfmt != C.BF16:
        fn = getattr(sf, f"{F._PFX[sfmt]}_to_{F._PFX[dfmt]}")
        return F._run(sfmt, fn, (bits,), rm, out_fmt=dfmt)
    eb, mb = X.GEOM[dfmt]
    if v.kind == "inf":
        res = X.pack_inf(dfmt, v.sign), 0
    elif v.mag == 0:
        res = v.sign << (eb + mb), 0
    else:
        res = X.round_value(dfmt, v.sign, v.mag, rm)
    if cross_check:
        if sfmt == C.BF16 and dfmt in (C.FP32, C.FP64):
            wide = (bits & 0xFFFF) << 16
            if dfmt == C.FP64:
                wide, _ = F._run(C.FP32, sf.f32_to_f64, (wide,), rm, out_fmt=C.FP64)
            _check(res[0], wide, "BF16 widening")
            if res[1]:
                raise F.CrossCheckError("BF16 widening raised flags")
        elif rm == C.RNE and dfmt in (C.BF16, C.FP16):
            _check(res[0], _np_round(_float_of(sfmt, bits), dfmt),
                   f"{sfmt}->{dfmt} RNE")
    return res


def fp_to_int(sfmt, bits, signed, width, rm, cross_check=True):
    if sfmt != C.BF16:
        return _sf_fp_to_int(sfmt, bits, signed, width, rm)
    res = X.to_int(sfmt, X.decode(sfmt, bits), signed, width, rm)
    if cross_check:
        ref = _sf_fp_to_int(C.FP32, (bits & 0xFFFF) << 16, signed, width, rm)
        if res != ref:
            raise F.CrossCheckError(f"BF16 to integer: exact {res}, via FP32 {ref}")
    return res


def int_to_fp(val, signed, width, dfmt, rm, cross_check=True):
    if dfmt != C.BF16:
        return _sf_int_to_fp(val, signed, width, dfmt, rm)
    res = X.from_int(dfmt, val, rm)
    if cross_check and rm == C.RNE and abs(val) <= 1 << 53:
        _check(res[0], _np_round(float(val), C.BF16), "integer to BF16 RNE")
    return res


def cvt(stype, dtype, bits, rm, cross_check=True):
    """Convert one element (bits of the source type) from stype to dtype in
    rounding mode rm; returns (destination bits, flags)."""
    if is_fp(stype):
        sfmt = FP_OF_TYPE[stype]
        bits &= (1 << C.FMT_WIDTH[sfmt]) - 1
        if is_fp(dtype):
            return fp_to_fp(sfmt, FP_OF_TYPE[dtype], bits, rm, cross_check)
        signed, width = INT_OF_TYPE[dtype]
        return fp_to_int(sfmt, bits, signed, width, rm, cross_check)
    signed, width = INT_OF_TYPE[stype]
    if not is_fp(dtype):
        raise ValueError("integer to integer conversion is not a CVT")
    val = bits & ((1 << width) - 1)
    if signed and val >> (width - 1):
        val -= 1 << width
    return int_to_fp(val, signed, width, FP_OF_TYPE[dtype], rm, cross_check)


_NP_OF_TYPE = {C.T_FP32: (np.float32, np.uint32), C.T_FP16: (np.float16, np.uint16),
               C.T_BF16: (ml_dtypes.bfloat16, np.uint16)}


def _ml_widen(byte, fmt8, dtype):
    dt, ut = _NP_OF_TYPE[dtype]
    return int(np.array([byte], dtype=np.uint8).view(P8.NP8[fmt8]).astype(dt).view(ut)[0])


def _cross_check8(stype, dtype, bits, fmt8, sat, res):
    if stype == C.T_FP64:  # widening: stype is the FP8 side (type field 0)
        if P8.decode(bits, fmt8).kind != "nan":
            _check(res[0], _ml_widen(bits, fmt8, dtype), f"FP8 {P8.FP8_NAMES[fmt8]} widening")
        return
    v = X.decode(FP_OF_TYPE[stype], bits)
    if v.kind == "nan":
        return
    ml = P8.ml_narrow_rne(stype, bits, fmt8)
    if P8.decode(res[0], fmt8).kind == "nan":
        if P8.decode(ml, fmt8).kind != "nan":
            raise F.CrossCheckError(f"FP8 narrowing of 0x{bits:x}: model NaN, ml-dtypes "
                                    f"0x{ml:02x}")
        return
    if sat and res[1] & C.OF or sat and v.kind == "inf":
        return  # OFP8 saturation: ml-dtypes' astype does not saturate
    _check(res[0], ml, f"{TYPE_NAMES[stype]} to FP8 {P8.FP8_NAMES[fmt8]} RNE")


def cvt8(stype, dtype, bits, rm, fmt8, sat, cross_check=True):
    """FP8 conversion (CVT with F8CVT) of one element: widening when stype is
    0 (the FP8 side, format fmt8: 0 E4M3, 1 E5M2) to dtype FP32, FP16 or BF16,
    narrowing when dtype is 0 from stype FP32, FP16 or BF16, rounded once in
    mode rm with OFP8 saturation when sat. Returns (destination bits, flags)."""
    if stype == C.T_FP64:
        bits &= 0xFF
        res = P8.fp8_to(bits, fmt8, dtype)
    else:
        bits &= (1 << C.TYPE_WIDTH[stype]) - 1
        res = P8.fp8_from(stype, bits, fmt8, rm, sat)
    # widening is exact in every mode; narrowing is compared in RNE only
    if cross_check and (stype == C.T_FP64 or rm == C.RNE):
        _cross_check8(stype, dtype, bits, fmt8, sat, res)
    return res
