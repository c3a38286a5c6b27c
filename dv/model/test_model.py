"""Self-test of the reference model: the exact-fraction path against softfloatpy
(FP32, FP16), the BF16 path against ml-dtypes, and directed command checks.

Run: python -m pytest dv/model/test_model.py
"""

import random

import pytest

from . import consts as C
from . import encode as E
from . import fparith as F
from . import fp8 as P8
from . import fpexact as X
from .memory import MemImage
from .model import Geometry, OgvModel

SPECIALS32 = [0x0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0x1,
              0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0x3F800000, 0xBF800000, 0x00400000]
SPECIALS16 = [0x0, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7D00, 0x1, 0x83FF, 0x0400, 0x7BFF,
              0x3C00, 0xBC00]


def _rand(fmt, rng, specials):
    w = C.FMT_WIDTH[fmt]
    if rng.random() < 0.3:
        return rng.choice(specials)
    if rng.random() < 0.3:  # near-subnormal or near-overflow exponents
        eb, mb = X.GEOM[fmt]
        e = rng.choice([0, 1, 2, (1 << eb) - 2, (1 << eb) - 3])
        return (rng.getrandbits(1) << (w - 1)) | (e << mb) | rng.getrandbits(mb)
    return rng.getrandbits(w)


@pytest.mark.parametrize("fmt,specials", [(C.FP32, SPECIALS32), (C.FP16, SPECIALS16)])
def test_exact_path_matches_softfloat(fmt, specials):
    rng = random.Random(1234 + fmt)
    for _ in range(3000):
        x, y, z = (_rand(fmt, rng, specials) for _ in range(3))
        rm = rng.randrange(5)
        vx, vy, vz = (X.decode(fmt, v) for v in (x, y, z))
        assert X.fma(fmt, vx, vy, vz, rm) == F.fma3(fmt, x, y, z, rm), (x, y, z, rm)
        assert X.add(fmt, vx, vy, rm) == F.add2(fmt, x, y, rm), (x, y, rm)
        assert X.mul(fmt, vx, vy, rm) == F.mul2(fmt, x, y, rm), (x, y, rm)
        assert X.div(fmt, vx, vy, rm) == F.div2(fmt, x, y, rm), (x, y, rm)
        assert X.sqrt(fmt, vx, rm) == F.sqrt1(fmt, x, rm), (x, rm)


def test_bf16_cross_checked():
    rng = random.Random(99)
    for _ in range(3000):
        x, y, z = (rng.getrandbits(16) for _ in range(3))
        F.fma3(C.BF16, x, y, z, C.RNE)  # raises CrossCheckError on a disagreement
        F.add2(C.BF16, x, y, C.RNE)
        F.mul2(C.BF16, x, y, C.RNE)


def test_known_values():
    # 1.0 + 2^-24 in FP32 RNE: exact tie -> 1.0, NX
    assert F.add2(C.FP32, 0x3F800000, 0x33800000, C.RNE) == (0x3F800000, C.NX)
    # inf x 0 + qNaN raises NV
    assert F.fma3(C.FP32, 0x7F800000, 0, 0x7FC00000, C.RNE) == (0x7FC00000, C.NV)
    # x + (-x) is -0 in RDN
    assert F.add2(C.FP64, 0x3FF0000000000000, 0xBFF0000000000000, C.RDN)[0] == 1 << 63
    # FP64 -> FP16 landing in the subnormal range: 2^-20 -> 0x0010
    assert F.cvt(C.T_FP64, C.T_FP16, 0x3EB0000000000000, C.RNE) == (0x0010, 0)
    # NaN -> int32 saturates to the largest value
    assert F.cvt(C.T_FP32, C.T_I32, 0x7FC00000, C.RNE) == (0x7FFFFFFF, C.NV)
    assert F.cvt(C.T_FP32, C.T_U32, 0xBF800000, C.RNE) == (0, C.NV)


def _model():
    g = Geometry.of_config(0)
    return OgvModel(g, MemImage(1 << 16, g.beat_bytes))


def test_setvl_and_illegal():
    m = _model()
    assert m.execute(E.setvl(1000, 32, 8)).rsp.result == 128
    assert m.execute(E.setvl(0, 64, 1)).rsp.result == 0
    r = m.execute(E.setrm(6)).rsp  # SETRM above 4 (SEW 8 is legal: test_segment)
    assert (r.status, r.cause, r.seq) == (C.ST_TRAP, C.C_ILLEGAL, 2)
    assert m.execute(E.setvl(4, 32, 1)).rsp.status == C.ST_FLUSHED
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    assert m.execute(E.setvl(4, 32, 1)).rsp.result == 4
    # FMT of a load or store must match SEW
    r = m.execute(E.load(0, 0x100, sew=64)).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    assert m.execute(E.store(0, 0x100, sew=32)).rsp.status == C.ST_OK


def test_fp_trap_lowest_element():
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    one, big = 0x3F800000, 0x7F7FFFFF
    for i in range(16):
        m.set_elem(m.vrf, 2, i, 32, big if i in (5, 9) else one)
        m.set_elem(m.vrf, 3, i, 32, big if i in (5, 9) else one)
    m.execute(E.settrap(C.OF))
    r = m.execute(E.fma(C.MUL, 1, 2, 3)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_FP, 5)
    assert r.flags & C.OF
    assert m.get_elem(1, 0, 32) == 0  # destination unchanged


# ---------------------------------------------------------------- FDOT4
FDOT4 = 16
E4M3, E5M2 = 0, 1


def _fdot4(vd, vs1, vs2, fa=E4M3, fb=E4M3, rm=C.RNE, scalar=None, htag=0):
    """FDOT4 frame built from the programming model's fields (F8A bit 44, F8B 45)."""
    fr = E.fma(FDOT4, vd, vs1, vs2, fmt=C.FP32, rm=rm, scalar=scalar, htag=htag)
    fr[0] |= (fa << 44) | (fb << 45)
    return fr


def _fill_bytes(m, reg, nregs, rng):
    off = reg * m.g.vreg_bytes
    m.vrf[off:off + nregs * m.g.vreg_bytes] = rng.randbytes(nregs * m.g.vreg_bytes)


def test_fdot4_known_values():
    """Hand-computed sums: E4M3 0x38 = 1.0, 0x40 = 2.0, 0x48 = 4.0, 0xB8 = -1.0;
    E5M2 0x3C = 1.0, 0x7C = +inf."""
    m = _model()
    m.execute(E.setvl(2, 32, 1))
    m.set_elem(m.vrf, 1, 0, 32, 0x38404838)  # a = 1, 4, 2, 1 (byte 0 first)
    m.set_elem(m.vrf, 2, 0, 32, 0x38384040)  # b = 2, 2, 1, 1
    m.set_elem(m.vrf, 3, 0, 32, 0x3F800000)  # c = 1.0
    m.set_elem(m.vrf, 1, 1, 32, 0x000000B8)  # a = -1, 0, 0, 0
    m.set_elem(m.vrf, 2, 1, 32, 0x00000038)  # b = 1, 0, 0, 0
    m.set_elem(m.vrf, 3, 1, 32, 0x3F800000)  # c = 1.0: exact zero sum
    m.set_elem(m.vrf, 3, 2, 32, 0x12345678)  # past VL: kept
    r = m.execute(_fdot4(3, 1, 2)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0)
    assert m.get_elem(3, 0, 32) == 0x41600000  # 1 + (2 + 8 + 2 + 1) = 14
    assert m.get_elem(3, 1, 32) == 0
    assert m.get_elem(3, 2, 32) == 0x12345678
    m.execute(E.setrm(C.RDN))
    m.set_elem(m.vrf, 3, 1, 32, 0x3F800000)
    m.execute(E.setvl(2, 32, 1))
    m.execute(_fdot4(3, 1, 2, rm=C.RM_DYN))
    assert m.get_elem(3, 1, 32) == 0x80000000  # x + (-x) is -0 in RDN
    # E5M2 infinity times a zero: invalid, canonical NaN
    m.set_elem(m.vrf, 4, 0, 32, 0x0000007C)
    m.set_elem(m.vrf, 5, 0, 32, 0x00000000)
    m.set_elem(m.vrf, 6, 0, 32, 0x3F800000)
    m.execute(E.setvl(1, 32, 1))
    r = m.execute(_fdot4(6, 4, 5, fa=E5M2, fb=E4M3)).rsp
    assert (r.status, r.flags) == (C.ST_OK, C.NV)
    assert m.get_elem(6, 0, 32) == 0x7FC00000


@pytest.mark.parametrize("lmul", [1, 2, 4, 8])
def test_fdot4_layout_vl_and_scalar(lmul):
    """Element i reads word i of VS1 and VS2 (bytes 4i..4i+3 of the SEW-8
    groups) and element i of VD; VL counts dot products at SEW 32; the
    vector-scalar form uses the scalar's low four bytes for every element;
    elements at or above VL keep their old values."""
    rng = random.Random(40 + lmul)
    m = _model()
    vlmax = lmul * m.g.vlen // 32
    for vl in sorted({0, 1, vlmax // 2 + 1, vlmax}):
        for fa in (E4M3, E5M2):
            for fb in (E4M3, E5M2):
                for vs in (False, True):
                    vd, va, vb = 0, 8, 16
                    for reg in (vd, va, vb):
                        _fill_bytes(m, reg, lmul, rng)
                    old = bytes(m.reg_bytes(vd, lmul))
                    scalar = rng.getrandbits(64) if vs else None
                    rm = rng.randrange(5)
                    m.execute(E.setvl(vl, 32, lmul))
                    m.execute(E.settrap(0))
                    r = m.execute(_fdot4(vd, va, vb, fa, fb, rm, scalar)).rsp
                    flags = 0
                    for i in range(vlmax):
                        got = m.get_elem(vd, i, 32)
                        c = int.from_bytes(old[4 * i:4 * i + 4], "little")
                        if i >= vl:
                            assert got == c
                            continue
                        sa = scalar if vs else m.get_elem(va, i, 32)
                        ab = [(sa >> (8 * k)) & 0xFF for k in range(4)]
                        wb = m.get_elem(vb, i, 32)
                        bb = [(wb >> (8 * k)) & 0xFF for k in range(4)]
                        want, fl = P8.fdot4_ref(ab, bb, c, fa, fb, rm)
                        assert got == want, (vl, fa, fb, vs, i)
                        flags |= fl
                    assert (r.status, r.flags) == (C.ST_OK, flags)


def test_fdot4_overlap_reads_before_write():
    """VD may overlap a source: every element reads its operands first."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    for i in range(16):
        m.set_elem(m.vrf, 2, i, 32, 0x38383838)  # four E4M3 ones
    r = m.execute(_fdot4(2, 2, 2)).rsp  # d = d + 4 x (1 x 1), d read as FP32
    assert r.status == C.ST_OK
    want = P8.fdot4_ref([0x38] * 4, [0x38] * 4, 0x38383838, E4M3, E4M3, C.RNE)[0]
    assert all(m.get_elem(2, i, 32) == want for i in range(16))


def test_fdot4_illegal():
    """FDOT4 needs SEW 32 and FMT FP32, no WIDEN, aligned groups, bits 47:46
    and 43:40 zero; VSCALAR takes one scalar beat."""
    m = _model()
    cases = []
    m.execute(E.setvl(8, 32, 2))
    cases.append(_fdot4(1, 2, 4))                        # VD not aligned to LMUL 2
    cases.append(_fdot4(2, 3, 4))                        # VS1 not aligned
    cases.append(_fdot4(2, 4, 5))                        # VS2 not aligned
    fr = _fdot4(0, 2, 4)
    fr[0] |= 1 << 46                                     # F8CVT on FDOT4
    cases.append(fr)
    fr = _fdot4(0, 2, 4)
    fr[0] |= 1 << 47                                     # SAT on FDOT4
    cases.append(fr)
    fr = _fdot4(0, 2, 4)
    fr[0] |= 1 << 40
    cases.append(fr)
    fr = E.fma(FDOT4, 0, 2, 4, fmt=C.FP16)               # FMT not FP32
    cases.append(fr)
    fr = E.fma(FDOT4, 0, 2, 4, fmt=C.FP32, widen=1)      # WIDEN
    cases.append(fr)
    cases.append(_fdot4(0, 2, 4, rm=5))                  # RM 5
    cases.append(_fdot4(0, 2, 4)[:1] + [0])              # scalar beat without VSCALAR
    cases.append(_fdot4(0, 2, 4, scalar=1)[:1])          # VSCALAR without its beat
    fr = E.fma(C.MACC, 0, 2, 4)
    fr[0] |= 1 << 44                                     # F8A on an FP32 FMA
    cases.append(fr)
    for fr in cases:
        r = m.execute(fr).rsp
        assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL), hex(fr[0])
        assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    for sew in (8, 16, 64):                               # SEW 32 only
        m.execute(E.setvl_any(4, sew, 1))
        r = m.execute(_fdot4(0, 2, 4)).rsp
        assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL), sew
        m.execute(E.clrtrap())
    m.execute(E.setvl(8, 32, 2))
    assert m.execute(_fdot4(0, 2, 4, scalar=7)).rsp.status == C.ST_OK
    assert m.execute(_fdot4(0, 3, 4, scalar=7)).rsp.status == C.ST_OK  # VS1 not read


def test_fdot4_trap_lowest_element_and_rollback():
    """An enabled flag traps at the lowest element with the instruction's
    flags; the destination keeps its old value; flags are not accrued."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    for i in range(16):
        m.set_elem(m.vrf, 1, i, 32, 0x38383838)
        m.set_elem(m.vrf, 2, i, 32, 0x38383838)
        m.set_elem(m.vrf, 3, i, 32, 0x3F800000)
    # FLT_MAX + 4 x 448 x 448 overflows in RUP only (the sum is far below half an ulp)
    m.set_elem(m.vrf, 1, 6, 32, 0x7E7E7E7E)
    m.set_elem(m.vrf, 2, 6, 32, 0x7E7E7E7E)
    m.set_elem(m.vrf, 3, 6, 32, 0x7F7FFFFF)
    m.set_elem(m.vrf, 3, 11, 32, 0x7F7FFFFF)
    m.set_elem(m.vrf, 1, 11, 32, 0x7E7E7E7E)
    m.set_elem(m.vrf, 2, 11, 32, 0x7E7E7E7E)
    m.set_elem(m.vrf, 3, 12, 32, 0x3EAAAAAB)           # 1/3 + 4: NX
    old = bytes(m.reg_bytes(3, 1))
    m.execute(E.settrap(C.OF))
    r = m.execute(_fdot4(3, 1, 2)).rsp                   # RNE: NX only, no trap
    assert (r.status, r.flags) == (C.ST_OK, C.NX)
    assert m.get_elem(3, 6, 32) == 0x7F7FFFFF
    m.set_elem(m.vrf, 3, 6, 32, 0x7F7FFFFF)
    m.set_elem(m.vrf, 3, 11, 32, 0x7F7FFFFF)
    m.set_elem(m.vrf, 3, 12, 32, 0x3EAAAAAB)
    m.execute(E.clrflags())
    old = bytes(m.reg_bytes(3, 1))
    m.execute(E.setrm(C.RUP))
    r = m.execute(_fdot4(3, 1, 2, rm=C.RM_DYN)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_FP, 6)
    assert r.flags == C.OF | C.NX
    assert bytes(m.reg_bytes(3, 1)) == old
    assert m.execute(_fdot4(4, 1, 2)).rsp.status == C.ST_FLUSHED
    m.execute(E.clrtrap())
    assert m.execute(E.getflags()).rsp.result == 0
    m.execute(E.settrap(C.NX))
    r = m.execute(_fdot4(3, 1, 2, rm=C.RUP)).rsp
    assert (r.status, r.elem) == (C.ST_TRAP, 6)         # OF rows are NX as well
    m.execute(E.clrtrap())
    m.execute(E.settrap(C.UF | C.DZ))                    # FDOT4 never raises UF or DZ
    r = m.execute(_fdot4(3, 1, 2, rm=C.RUP)).rsp
    assert (r.status, r.flags) == (C.ST_OK, C.OF | C.NX)
    assert m.execute(E.getflags()).rsp.result == C.OF | C.NX


def test_fdot4_machine_checks():
    """Residue and lane-compare mismatches count FDOT4 as an FMA instruction;
    an uncorrectable word in an FP8 source beat or in the accumulator (VD is
    read) is an ECC_UE machine check, before any trap."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    m.inject_residue(nth=1)
    assert m.execute(E.fma(C.ADD, 1, 6, 6)).rsp.status == C.ST_OK
    r = m.execute(_fdot4(2, 6, 6)).rsp
    assert (r.status, r.cause, r.elem, r.flags) == (C.ST_MCHECK, C.C_RESIDUE, 0, 0)
    assert m.execute(_fdot4(3, 6, 6)).rsp.status == C.ST_FLUSHED
    m.execute(E.clrtrap())
    m.inject_lane_cmp()
    r = m.execute(_fdot4(2, 6, 6, scalar=0x38)).rsp
    assert (r.status, r.cause) == (C.ST_MCHECK, C.C_LANE_CMP)
    m.execute(E.clrtrap())
    m.inject_ecc_ue(7, 1, 0)                             # a source beat of VS2
    r = m.execute(_fdot4(2, 6, 7)).rsp
    assert (r.status, r.cause) == (C.ST_MCHECK, C.C_ECC_UE)
    m.execute(E.clrtrap())
    m.execute(E.setvl(8, 32, 1))                         # VL 8 touches beat 0 only
    assert m.execute(_fdot4(2, 6, 7)).rsp.status == C.ST_OK
    m.inject_ecc_ue(4, 0, 1)                             # the destination, not read yet
    for i in range(8):
        m.set_elem(m.vrf, 5, i, 32, 0x7E7E7E7E)
    m.set_elem(m.vrf, 4, 3, 32, 0x7F7FFFFF)
    m.execute(E.settrap(C.OF))
    r = m.execute(_fdot4(4, 5, 5)).rsp                   # reads VD: the UE operand first
    assert (r.status, r.cause) == (C.ST_MCHECK, C.C_ECC_UE)


def test_int_conversion_matches_softfloat():
    """The exact FP -> integer path against softfloatpy's RISC-V conversions."""
    import softfloatpy as sf
    rng = random.Random(7)
    fns = {(True, 32): sf.f32_to_i32, (False, 32): sf.f32_to_ui32,
           (True, 64): sf.f32_to_i64, (False, 64): sf.f32_to_ui64}
    for _ in range(4000):
        x = _rand(C.FP32, rng, SPECIALS32 + [0x4F000000, 0xCF000000, 0x5F800000, 0xBF000000])
        rm = rng.randrange(5)
        for (signed, width), fn in fns.items():
            sf.set_exception_flags(0)
            r = fn(sf.Float32.from_bytes(x.to_bytes(4, "big")), F._RM[rm], True)
            ref = int.from_bytes(r.to_bytes(), "big")
            fl = int(sf.get_exception_flags()) & 0x1F
            assert X.to_int(C.FP32, X.decode(C.FP32, x), signed, width, rm) == (ref, fl), (
                hex(x), rm, signed, width)


def test_ecc_ue_operand_and_rewrite():
    """An uncorrectable VRF word makes a reader of its beat MCHECK (ECC_UE) and
    trap; readers of other beats run; a full rewrite of the word clears it."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))  # one register: two beats of 32 bytes
    m.inject_ecc_ue(6, 1, 2)       # v6, beat 1 (elements 8..15), lane 2
    r = m.execute(E.store(6, 0x100, sew=32)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_MCHECK, C.C_ECC_UE, 0)
    assert m.execute(E.fma(C.ADD, 1, 2, 3)).rsp.status == C.ST_FLUSHED
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    m.execute(E.setvl(8, 32, 1))   # only beat 0 is read: no machine check
    assert m.execute(E.fma(C.ADD, 1, 6, 6)).rsp.status == C.ST_OK
    m.execute(E.setvl(16, 32, 1))
    r = m.execute(E.fma(C.MACC, 6, 2, 3)).rsp  # VD is an operand of MACC
    assert (r.status, r.cause) == (C.ST_MCHECK, C.C_ECC_UE)
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    assert m.execute(E.load(6, 0x200, sew=32)).rsp.status == C.ST_OK
    assert m.execute(E.store(6, 0x300, sew=32)).rsp.status == C.ST_OK


def _misc_cvt8(vd, vs2, htag=0):
    """CVT FP32 to E4M3 (F8CVT, DTYPE 0)."""
    from .misc_class import f8_bits
    fr = E.misc(C.CVT, vd, 0, vs2, stype=C.T_FP32, dtype=0, htag=htag)
    fr[0] |= f8_bits(f8a=0, f8cvt=1)
    return fr


def test_misc_tail_merge_ue():
    """A MISC writer whose partial last destination beat merges old bytes of
    an uncorrectable lane word (a lane word wholly at or above VL, or the
    partly active one) completes MCHECK with cause ECC_UE; a full last beat,
    or a lane word of the merged beat that is wholly active, rewrites the
    word whole (it is clean again); a beat past the last one is
    not written, so the word stays damaged for its next full reader."""
    m = _model()                   # four lanes: eight FP32 per beat, two per lane word
    mc, ok = C.ST_MCHECK, C.ST_OK
    cvt64 = E.misc(C.CVT, 4, 0, 7, stype=C.T_FP32, dtype=C.T_FP64)
    cases = [  # (VL, damaged (reg, beat, lane), frame, its status, the next reader's)
        (2, (4, 0, 1), E.misc(C.MVVV, 4, 0, 7), mc, None),     # lane 1 wholly past VL
        (3, (4, 0, 1), E.misc(C.MAX, 4, 6, 7), mc, None),      # lane 1 partly active
        (6, (4, 0, 3), E.misc(C.CLASS, 4, 0, 7), mc, None),
        (2, (4, 0, 1), E.misc(C.MVVF, 4, 0, 0, scalar=1), mc, None),
        (1, (4, 0, 1), cvt64, mc, None),                       # one FP64 element: lane 0
        (9, (4, 0, 1), _misc_cvt8(4, 7), mc, None),            # byte 8 active, 9..15 kept
        (4, (4, 1, 0), E.misc(C.MVVV, 4, 0, 7), ok, mc),       # beat 1 not written
        (0, (4, 0, 1), E.misc(C.MVVV, 4, 0, 7), ok, mc),       # VL 0: nothing written
        (2, (4, 0, 1), E.misc(C.MVFS, 0, 0, 7), ok, mc),       # no destination
        (8, (4, 0, 1), E.misc(C.SGNJ, 4, 6, 7), ok, ok),       # beat 0 written whole
        (3, (4, 0, 0), E.misc(C.MVVV, 4, 0, 7), ok, ok),       # lane 0 written whole
        (4, (4, 0, 1), cvt64, ok, ok),                         # four FP64: a whole beat
    ]
    for vl, word, frame, status, nxt in cases:
        m.reset()
        m.execute(E.setvl(16, 32, 1))
        m.inject_ecc_ue(*word)
        m.execute(E.setvl(vl, 32, 1))
        r = m.execute(frame).rsp
        assert r.status == status, (vl, word, r)
        if status == C.ST_MCHECK:
            assert (r.cause, r.flags, r.elem) == (C.C_ECC_UE, 0, 0)
            assert m.execute(E.misc(C.MVVV, 5, 0, 4)).rsp.status == C.ST_FLUSHED
            continue
        m.execute(E.setvl(16, 32, 1))                          # the next full reader
        r = m.execute(E.misc(C.MVVV, 5, 0, 4)).rsp
        assert r.status == nxt, (vl, word, r)
    # the safety-monitor configuration: one lane, a beat is one lane word
    g = Geometry.of_config(1)
    m = OgvModel(g, MemImage(1 << 16, g.beat_bytes))
    for vl, sew, status in ((1, 32, C.ST_MCHECK), (3, 16, C.ST_MCHECK), (2, 32, C.ST_OK)):
        m.reset()
        m.execute(E.setvl(4, 32, 1))
        m.inject_ecc_ue(4, 0, 0)
        m.execute(E.setvl(vl, sew, 1))
        fmt = C.FP32 if sew == 32 else C.FP16
        r = m.execute(E.misc(C.MVVV, 4, 0, 7, fmt=fmt)).rsp
        assert (r.status, r.cause) == (status, C.C_ECC_UE if status == C.ST_MCHECK else 0)
        if status == C.ST_OK:
            assert m.execute(E.store(4, 0x100, sew=32)).rsp.status == C.ST_OK


def test_trap_rollback_leaves_no_trace():
    """A trapping instruction and the FLUSHED ones behind it change no register;
    the next instruction after CLRTRAP sees the old values."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    one, big = 0x3F800000, 0x7F7FFFFF
    for i in range(16):
        m.set_elem(m.vrf, 2, i, 32, big if i == 7 else one)
        m.set_elem(m.vrf, 4, i, 32, 0x40000000 + i)
    before = bytes(m.vrf)
    m.execute(E.settrap(C.OF))
    r = m.execute(E.fma(C.MUL, 4, 2, 2)).rsp  # writes v4 in the design before the trap
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_FP, 7)
    assert m.execute(E.load(5, 0x100, sew=32)).rsp.status == C.ST_FLUSHED
    assert m.execute(E.fma(C.ADD, 6, 2, 2)).rsp.status == C.ST_FLUSHED
    assert bytes(m.vrf) == before
    assert not m.vrf_unspec  # a trap rolls back: nothing unspecified
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK


def test_mcheck_destinations_unspecified():
    """A machine check leaves its own destination unspecified, while a writer
    flushed behind it keeps its old value (restored); a store of unspecified
    bytes leaves memory unspecified; a rewrite makes them specified again; a
    reader of them is counted."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    rb = m.g.vreg_bytes
    m.inject_ecc_ue(2, 0, 0)
    r = m.execute(E.fma(C.ADD, 8, 2, 2)).rsp
    assert (r.status, r.cause) == (C.ST_MCHECK, C.C_ECC_UE)
    assert m.execute(E.fma(C.ADD, 9, 3, 3)).rsp.status == C.ST_FLUSHED   # writer
    assert m.execute(E.store(3, 0x100, sew=32)).rsp.status == C.ST_FLUSHED
    assert m.vrf_unspec == set(range(8 * rb, 9 * rb))
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    m.execute(E.fma(C.ADD, 10, 3, 3))  # after CLRTRAP: ordinary, specified
    assert m.vrf_unspec == set(range(8 * rb, 9 * rb))
    m.execute(E.fma(C.ADD, 11, 9, 9))  # the flushed writer's old value: specified
    assert not m.unspec_reads
    m.execute(E.fma(C.ADD, 12, 8, 8))  # the machine-checked destination
    assert len(m.unspec_reads) == 1
    m.execute(E.store(8, 0x200, sew=32))
    assert set(range(0x200, 0x200 + rb)) <= m.mem.unspecified
    m.execute(E.load(8, 0x400, sew=32))
    m.execute(E.store(8, 0x200, sew=32))
    assert not set(range(0x200, 0x200 + rb)) & m.mem.unspecified
    m.execute(E.fma(C.ADD, 13, 8, 8))  # rewritten by the load: specified
    assert len(m.unspec_reads) == 1


def test_machine_check_last_undoes_a_load():
    """A watchdog or AXI-timeout machine check on the youngest command (a load):
    its VRF write is undone, it completes MCHECK and its destination is
    unspecified; younger commands are FLUSHED and leave their destinations
    as they were."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    m.mem.write(0x100, bytes(range(64)))
    before = bytes(m.vrf)
    m.execute(E.load(3, 0x100, sew=32, htag=0x55))
    r = m.machine_check_last(C.C_WATCHDOG)
    assert (r.status, r.cause, r.htag, r.seq) == (C.ST_MCHECK, C.C_WATCHDOG, 0x55, 1)
    assert bytes(m.vrf) == before
    rb = m.g.vreg_bytes
    assert m.vrf_unspec == set(range(3 * rb, 4 * rb))
    assert m.execute(E.fma(C.ADD, 4, 1, 1)).rsp.status == C.ST_FLUSHED
    assert m.vrf_unspec == set(range(3 * rb, 4 * rb))
    assert bytes(m.vrf) == before
    with pytest.raises(ValueError):
        m.execute(E.clrtrap())
        m.execute(E.store(1, 0x300, sew=32))
        m.machine_check_last(C.C_WATCHDOG)


def test_expect_mcheck():
    """A machine check arranged by the test hits the next command (a store: no
    memory write); FLUSHED commands behind it do not consume it."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    m.expect_mcheck(C.C_AXI_TIMEOUT)
    r = m.execute(E.store(1, 0x100, sew=32, htag=7)).rsp
    assert (r.status, r.cause, r.htag) == (C.ST_MCHECK, C.C_AXI_TIMEOUT, 7)
    assert m.mem.read(0x100, 64) == bytes(64)
    assert m.execute(E.load(2, 0x100, sew=32)).rsp.status == C.ST_FLUSHED
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    assert m.execute(E.load(2, 0x100, sew=32)).rsp.status == C.ST_OK


def test_restore_ecc_ue():
    """A trapping FMA that overwrote an uncorrectable word completes MCHECK
    ECC_UE with the trap's flags and element; a trap that did not write the
    damaged beat stays a TRAP."""
    m = _model()
    m.execute(E.setvl(8, 32, 1))   # beat 0 of each register only
    one, big = 0x3F800000, 0x7F7FFFFF
    for i in range(16):
        m.set_elem(m.vrf, 2, i, 32, big if i == 3 else one)
    m.inject_ecc_ue(7, 1, 0)       # beat 1: not written with VL 8
    m.execute(E.settrap(C.OF))
    r = m.execute(E.fma(C.MUL, 7, 2, 2)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_FP, 3)
    m.execute(E.clrtrap())
    m.inject_ecc_ue(7, 0, 0)
    r = m.execute(E.fma(C.MUL, 7, 2, 2)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_MCHECK, C.C_ECC_UE, 3)
    assert r.flags & C.OF


def test_residue_machine_check():
    """A residue error on the nth next FMA makes it MCHECK (RESIDUE, no flags,
    element 0) and trap; loads, stores and flushed FMAs do not count."""
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    m.inject_residue(nth=1)
    assert m.execute(E.load(6, 0x100, sew=32)).rsp.status == C.ST_OK
    assert m.execute(E.fma(C.MUL, 1, 6, 6)).rsp.status == C.ST_OK  # FMA number 0
    r = m.execute(E.fma(C.ADD, 2, 6, 6)).rsp                      # FMA number 1
    assert (r.status, r.cause, r.elem, r.flags) == (C.ST_MCHECK, C.C_RESIDUE, 0, 0)
    assert m.execute(E.fma(C.ADD, 3, 6, 6)).rsp.status == C.ST_FLUSHED
    assert m.execute(E.clrtrap()).rsp.status == C.ST_OK
    assert m.execute(E.fma(C.ADD, 3, 6, 6)).rsp.status == C.ST_OK  # nothing left armed


# segmented and fault-only-first accesses, SEW 8 (run with this file)
from .test_segment import *  # noqa: E402,F401,F403
