"""Self-test of the reference model: the exact-fraction path against softfloatpy
(FP32, FP16), the BF16 path against ml-dtypes, and directed command checks.

Run: python -m pytest dv/model/test_model.py
"""

import random

import pytest

from . import consts as C
from . import encode as E
from . import fparith as F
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
