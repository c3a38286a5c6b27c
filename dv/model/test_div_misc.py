"""Self-test of the model's DIV and MISC classes: each softfloatpy result
against the exact-fraction path (every rounding mode), the BF16 exact path
against ml-dtypes (inside the arithmetic, which raises CrossCheckError on a
disagreement), directed values of the programming model, and instruction-level
checks of operand usage, destination groups, tails and traps.

Run: python -m pytest dv/model/test_div_misc.py
"""

import random
from fractions import Fraction

import pytest

from . import consts as C
from . import cvt_arith as V
from . import divsqrt_arith as D
from . import encode as E
from . import fpexact as X
from .memory import MemImage
from .model import Geometry, OgvModel

FMTS = (C.FP64, C.FP32, C.FP16, C.BF16)
N_RANDOM = 1500


def rand_operand(fmt, rng):
    """Specials, subnormals, exponents near the ends of the range, or any bits."""
    eb, mb = X.GEOM[fmt]
    w = C.FMT_WIDTH[fmt]
    s = rng.getrandbits(1) << (w - 1)
    r = rng.random()
    emax = (1 << eb) - 1
    if r < 0.15:
        return s | rng.choice([0, emax << mb, (emax << mb) | 1, (emax << mb) | (1 << (mb - 1)),
                               1, (1 << mb) - 1, 1 << mb, ((emax - 1) << mb) | ((1 << mb) - 1),
                               ((emax >> 1) << mb)])
    if r < 0.3:
        return s | rng.randrange(1, 1 << mb)
    if r < 0.45:
        return s | (rng.choice([1, 2, emax - 1, emax - 2]) << mb) | rng.getrandbits(mb)
    if r < 0.6:  # exact quotients and roots: short significands
        e = (emax >> 1) + rng.randint(-4, 4)
        return s | (e << mb) | (rng.getrandbits(3) << (mb - 3))
    return rng.getrandbits(w)


def exact_div(fmt, x, y, rm):
    return X.div(fmt, X.decode(fmt, x), X.decode(fmt, y), rm)


def exact_sqrt(fmt, x, rm):
    return X.sqrt(fmt, X.decode(fmt, x), rm)


@pytest.mark.parametrize("fmt", FMTS)
def test_div_sqrt_two_paths(fmt):
    """softfloatpy (FP64/FP32/FP16) against the exact path; BF16 exact path
    against ml-dtypes in RNE (raised inside D.div / D.sqrt)."""
    rng = random.Random(0xD1 + fmt)
    for _ in range(N_RANDOM):
        x, y = rand_operand(fmt, rng), rand_operand(fmt, rng)
        for rm in range(5):
            assert D.div(fmt, x, y, rm) == exact_div(fmt, x, y, rm), (fmt, hex(x), hex(y), rm)
            assert D.sqrt(fmt, x, rm) == exact_sqrt(fmt, x, rm), (fmt, hex(x), rm)


def test_div_known_values():
    one, two = 0x3F800000, 0x40000000
    assert D.div(C.FP32, one, two, C.RNE) == (0x3F000000, 0)
    assert D.div(C.FP32, one, 0, C.RNE) == (0x7F800000, C.DZ)
    assert D.div(C.FP32, 0x80000000, 0, C.RNE) == (0x7FC00000, C.NV)
    assert D.div(C.FP32, 0x7F800000, 0xFF800000, C.RNE) == (0x7FC00000, C.NV)
    assert D.div(C.FP32, 0x7FA00000, one, C.RNE) == (0x7FC00000, C.NV)
    assert D.div(C.FP32, 0x7FC00001, one, C.RNE) == (0x7FC00000, 0)
    assert D.div(C.BF16, 0x3F80, 0x4040, C.RNE) == (0x3EAB, C.NX)
    # largest normal over the smallest subnormal overflows
    assert D.div(C.FP16, 0x7BFF, 0x0001, C.RTZ) == (0x7BFF, C.OF | C.NX)
    assert D.div(C.FP16, 0x7BFF, 0x0001, C.RNE) == (0x7C00, C.OF | C.NX)
    assert D.sqrt(C.FP64, 0x4010000000000000, C.RNE) == (0x4000000000000000, 0)
    assert D.sqrt(C.FP32, 0x80000000, C.RNE) == (0x80000000, 0)
    assert D.sqrt(C.FP32, 0xBF800000, C.RNE) == (0x7FC00000, C.NV)
    assert D.sqrt(C.FP16, 0x0001, C.RNE)[0] == 0x0C00  # 2^-24 -> 2^-12
    assert D.sqrt(C.BF16, 0x4080, C.RUP) == (0x4000, 0)


ALL_TYPES = range(8)
CVT_PAIRS = [(s, d) for s in ALL_TYPES for d in ALL_TYPES if V.is_conversion(s, d)]
INT_EDGES = [0, 1, -1, 2**31 - 1, -2**31, 2**32 - 1, 2**63 - 1, -2**63, 2**64 - 1,
             2**24 + 1, 2**53 + 1, 2**11 + 1, 65519, 65520, -65520]


def rand_int(width, signed, rng):
    r = rng.random()
    if r < 0.3:
        v = rng.choice(INT_EDGES) + rng.randint(-2, 2)
    elif r < 0.6:
        v = rng.getrandbits(rng.randint(1, width))
    else:
        v = rng.getrandbits(width)
    return v & ((1 << width) - 1)


def rand_src(stype, rng):
    if V.is_fp(stype):
        fmt = V.FP_OF_TYPE[stype]
        if rng.random() < 0.3:  # values near the integer boundaries
            b = rng.choice([31, 32, 63, 64, 0, 1, 15, 16])
            mag = Fraction(2) ** b + rng.choice([0, -1, 1, Fraction(1, 2), -Fraction(1, 2)])
            bits, _ = X.round_value(fmt, rng.getrandbits(1), abs(mag), rng.randrange(5))
            return bits
        return rand_operand(fmt, rng)
    signed, width = V.INT_OF_TYPE[stype]
    return rand_int(width, signed, rng)


def exact_cvt(stype, dtype, bits, rm):
    """Second path for every conversion: fpexact only."""
    if V.is_fp(stype):
        sfmt = V.FP_OF_TYPE[stype]
        v = X.decode(sfmt, bits)
        if not V.is_fp(dtype):
            signed, width = V.INT_OF_TYPE[dtype]
            return X.to_int(sfmt, v, signed, width, rm)
        dfmt = V.FP_OF_TYPE[dtype]
        eb, mb = X.GEOM[dfmt]
        if v.kind == "nan":
            return X.QNAN[dfmt], (C.NV if v.snan else 0)
        if v.kind == "inf":
            return X.pack_inf(dfmt, v.sign), 0
        if v.mag == 0:
            return v.sign << (eb + mb), 0
        return X.round_value(dfmt, v.sign, v.mag, rm)
    signed, width = V.INT_OF_TYPE[stype]
    val = bits
    if signed and val >> (width - 1):
        val -= 1 << width
    return X.from_int(V.FP_OF_TYPE[dtype], val, rm)


@pytest.mark.parametrize("stype,dtype", CVT_PAIRS,
                         ids=[f"{V.TYPE_NAMES[s]}-{V.TYPE_NAMES[d]}" for s, d in CVT_PAIRS])
def test_cvt_two_paths(stype, dtype):
    rng = random.Random(0xC0 + 8 * stype + dtype)
    for _ in range(400):
        x = rand_src(stype, rng)
        for rm in range(5):
            assert V.cvt(stype, dtype, x, rm) == exact_cvt(stype, dtype, x, rm), (
                V.TYPE_NAMES[stype], V.TYPE_NAMES[dtype], hex(x), rm)


def test_cvt_known_values():
    T = C
    # FP64 -> FP16 in the subnormal range, and just under the smallest subnormal
    assert V.cvt(T.T_FP64, T.T_FP16, 0x3EB0000000000000, C.RNE) == (0x0010, 0)
    assert V.cvt(T.T_FP64, T.T_FP16, 0x3E60000000000000, C.RNE) == (0x0000, C.UF | C.NX)
    assert V.cvt(T.T_FP64, T.T_FP16, 0x3E60000000000000, C.RUP) == (0x0001, C.UF | C.NX)
    # FP64 -> BF16 overflow by mode
    big = 0x47F0000000000000  # 2^128
    assert V.cvt(T.T_FP64, T.T_BF16, big, C.RNE) == (0x7F80, C.OF | C.NX)
    assert V.cvt(T.T_FP64, T.T_BF16, big, C.RTZ) == (0x7F7F, C.OF | C.NX)
    # integer boundaries
    assert V.cvt(T.T_FP64, T.T_I32, 0x41DFFFFFFFC00000, C.RNE) == (2**31 - 1, 0)
    assert V.cvt(T.T_FP64, T.T_I32, 0x41E0000000000000, C.RNE) == (2**31 - 1, C.NV)
    assert V.cvt(T.T_FP64, T.T_I32, 0xC1E0000000000000, C.RNE) == (0x80000000, 0)
    assert V.cvt(T.T_FP64, T.T_U32, 0xBFE0000000000000, C.RNE) == (0, C.NX)
    assert V.cvt(T.T_FP64, T.T_U32, 0xBFF0000000000000, C.RNE) == (0, C.NV)
    assert V.cvt(T.T_FP32, T.T_U64, 0x7FC00000, C.RNE) == (2**64 - 1, C.NV)
    assert V.cvt(T.T_FP32, T.T_I64, 0xFF800000, C.RNE) == (2**63, C.NV)
    assert V.cvt(T.T_BF16, T.T_I32, 0xFF80, C.RNE) == (0x80000000, C.NV)
    assert V.cvt(T.T_U64, T.T_FP32, 2**64 - 1, C.RTZ) == (0x5F7FFFFF, C.NX)
    assert V.cvt(T.T_I64, T.T_BF16, 2**63, C.RNE) == (0xDF00, 0)
    assert V.cvt(T.T_I32, T.T_FP16, 65520, C.RNE) == (0x7C00, C.OF | C.NX)
    # NaN payloads and signs are not kept
    assert V.cvt(T.T_FP32, T.T_FP64, 0xFFC12345, C.RNE) == (0x7FF8000000000000, 0)
    assert V.cvt(T.T_FP16, T.T_BF16, 0xFD01, C.RNE) == (0x7FC0, C.NV)


# ---------------------------------------------------------------- instruction level
def _model(config=0):
    g = Geometry.of_config(config)
    return OgvModel(g, MemImage(1 << 16, g.beat_bytes))


def _fill(m, reg, nregs, width, vals):
    for i, v in enumerate(vals[: nregs * m.g.vlen // width]):
        m.set_elem(m.vrf, reg, i, width, v)


def test_div_instruction_forms():
    m = _model()
    m.execute(E.setvl(10, 32, 1))
    _fill(m, 2, 1, 32, [0x40000000] * 16)   # a = 2
    _fill(m, 4, 1, 32, [0x40C00000] * 16)   # b = 6
    _fill(m, 6, 1, 32, [0xDEADBEEF] * 16)
    assert m.execute(E.div(C.DIV, 6, 2, 4)).rsp.status == C.ST_OK
    assert [m.get_elem(6, i, 32) for i in (0, 9, 10)] == [0x40400000, 0x40400000, 0xDEADBEEF]
    assert m.execute(E.div(C.RDIV, 6, 2, 4)).rsp.flags == C.NX  # 2/6
    r = m.execute(E.div(C.DIV, 8, 0, 4, scalar=0x40800000 | (0x1234 << 32))).rsp
    assert r.status == C.ST_OK and m.get_elem(8, 3, 32) == 0x3FC00000  # 6/4
    assert m.execute(E.div(C.SQRT, 10, 0, 4)).rsp.flags == C.NX
    # VSCALAR on SQRT is illegal
    w = E.vector_word(C.CLS_DIV, C.SQRT, 10, 0, 4, vscal=1, fmt=C.FP32)
    r = m.execute([w, 0]).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)
    m.execute(E.clrtrap())
    # DZ trap at element 3: destination unchanged, lowest element reported
    _fill(m, 12, 1, 32, [0x3F800000] * 3 + [0] * 13)
    m.execute(E.settrap(C.DZ))
    before = bytes(m.reg_bytes(14, 1))
    r = m.execute(E.div(C.DIV, 14, 12, 4)).rsp
    assert (r.status, r.cause, r.elem, r.flags) == (C.ST_TRAP, C.C_FP, 3, C.DZ)
    assert bytes(m.reg_bytes(14, 1)) == before


def test_misc_instruction_forms():
    m = _model()
    m.execute(E.setvl(4, 16, 1))
    _fill(m, 2, 1, 16, [0x3C00, 0x7E00, 0x8000, 0x7D00])   # a
    _fill(m, 4, 1, 16, [0x4000, 0x3C00, 0x0000, 0xBC00])   # b
    r = m.execute(E.misc(C.MIN, 6, 2, 4, fmt=C.FP16)).rsp
    assert r.flags == C.NV   # signaling NaN in element 3
    assert [m.get_elem(6, i, 16) for i in range(4)] == [0x3C00, 0x3C00, 0x8000, 0xBC00]
    m.execute(E.misc(C.FLT, 6, 2, 4, fmt=C.FP16))
    assert [m.get_elem(6, i, 16) for i in range(4)] == [0, 0, 0, 0]
    m.execute(E.misc(C.FLE, 6, 2, 4, fmt=C.FP16))
    assert [m.get_elem(6, i, 16) for i in range(4)] == [0, 0, 0xFFFF, 0]
    m.execute(E.misc(C.CLASS, 6, 0, 2, fmt=C.FP16))
    assert [m.get_elem(6, i, 16) for i in range(4)] == [1 << 6, 1 << 9, 1 << 3, 1 << 8]
    m.execute(E.misc(C.MVVF, 6, 0, 0, fmt=C.FP16, scalar=0xABCD_1234))
    assert m.get_elem(6, 3, 16) == 0x1234
    r = m.execute(E.misc(C.MVFS, 0, 0, 4, fmt=C.FP16)).rsp
    assert r.result == 0x4000
    # widening CVT FP16 -> FP64: a group of 4 registers, VD aligned to 4
    m.execute(E.setvl(32, 16, 1))
    _fill(m, 2, 1, 16, [0x3C00 + i for i in range(32)])
    w = E.misc(C.CVT, 6, 0, 2, fmt=C.FP16, stype=C.T_FP16, dtype=C.T_FP64)
    r = m.execute(w).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)
    m.execute(E.clrtrap())
    assert m.execute(E.misc(C.CVT, 8, 0, 2, fmt=C.FP16, stype=C.T_FP16,
                            dtype=C.T_FP64)).rsp.status == C.ST_OK
    assert m.get_elem(8, 31, 64) == V.cvt(C.T_FP16, C.T_FP64, 0x3C00 + 31, C.RNE)[0]
    # narrowing FP64 -> FP16, tail kept
    m.execute(E.setvl(3, 64, 1))
    _fill(m, 10, 1, 16, [0x5555] * 32)
    m.execute(E.misc(C.CVT, 10, 0, 8, fmt=C.FP64, stype=C.T_FP64, dtype=C.T_FP16))
    assert [m.get_elem(10, i, 16) for i in range(4)] == [0x3C00, 0x3C01, 0x3C02, 0x5555]
    # FMT is not checked for CVT; STYPE must match SEW
    r = m.execute(E.misc(C.CVT, 12, 0, 8, fmt=C.FP32, stype=C.T_FP64, dtype=C.T_FP16)).rsp
    assert r.status == C.ST_OK
    r = m.execute(E.misc(C.CVT, 12, 0, 8, fmt=C.FP64, stype=C.T_FP32, dtype=C.T_FP16)).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)
    m.execute(E.clrtrap())
    # widths differ: the destination group must not overlap the source group
    m.execute(E.setvl(8, 32, 2))
    for vd, vs2, ok in ((4, 6, False), (8, 6, True), (4, 4, False)):
        r = m.execute(E.misc(C.CVT, vd, 0, vs2, fmt=C.FP32, stype=C.T_FP32,
                             dtype=C.T_FP64)).rsp
        assert (r.status == C.ST_OK) == ok, (vd, vs2)
        m.execute(E.clrtrap())
    # equal widths may overlap; more than 8 destination registers is illegal
    assert m.execute(E.misc(C.CVT, 6, 0, 6, fmt=C.FP32, stype=C.T_FP32,
                            dtype=C.T_I32)).rsp.status == C.ST_OK
    m.execute(E.setvl(8, 16, 8))
    r = m.execute(E.misc(C.CVT, 0, 0, 16, fmt=C.FP16, stype=C.T_FP16, dtype=C.T_FP32)).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)
    m.execute(E.clrtrap())
    # MVFS reads element 0 whatever VL is
    m.execute(E.setvl(0, 16, 1))
    assert m.execute(E.misc(C.MVFS, 0, 0, 4, fmt=C.FP16)).rsp.result == 0x4000
