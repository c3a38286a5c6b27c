"""Self-test of OgvModel.flushed_writes_saved: a trap's restore writes back
the old values that younger (flushed) writers saved when they wrote before
the flush; an old value with an uncorrectable word makes the trap MCHECK
with cause ECC_UE, the trap's flags and element (programming model,
Instruction semantics, exceptions and traps, the paragraph on restored
words; commit chapter, Save and Restore).

Every case damages lane word 1 of beat 0 of v4 (main configuration) and
traps on an older LOAD of v12 (SLVERR on its first beat) unless it says
otherwise.

Run: python -m pytest dv/model/test_trap_restore_saved.py
"""

import pytest

from . import consts as C
from . import encode as E
from .memory import MemImage
from .model import Geometry, OgvModel

DST, SRC_A, SRC_B, SLOW, SPARE = 4, 6, 7, 12, 8
MEM, BAD = 0x1000, 0x2000
MC, TRAP, FL = C.ST_MCHECK, C.ST_TRAP, C.ST_FLUSHED


def _model(config=0, lane=1):
    g = Geometry.of_config(config)
    m = OgvModel(g, MemImage(1 << 16, g.beat_bytes))
    for i in range(64):
        m.mem.write(MEM + 4 * i, (0x3FC00000 + (i << 12)).to_bytes(4, "little"))
    m.mem.rd_err[m.mem.beat_of(BAD)] = C.RESP_SLVERR
    vmax = g.vlen // 32
    m.execute(E.setvl(vmax, 32, 1))
    for r in (SRC_A, SRC_B, DST, SPARE):
        m.execute(E.load(r, MEM))
    m.inject_ecc_ue(DST, 0, lane)
    return m


def _trap(m):
    r = m.execute(E.load(SLOW, BAD)).rsp
    assert (r.status, r.cause, r.elem) == (TRAP, C.C_LOAD_SLVERR, 0)
    return r


def _flushed(m, frame):
    r = m.execute(frame).rsp
    assert r.status == FL
    return r.seq


def _unspec(m, reg):
    rb = m.g.vreg_bytes
    return set(range(reg * rb, (reg + 1) * rb)) <= m.vrf_unspec


def _store_mchecks(m, reg=DST):
    """After CLRTRAP, a full reader of reg (a store) finds the damaged word."""
    m.execute(E.clrtrap())
    m.execute(E.setvl(m.g.vlen // 32, 32, 1))
    r = m.execute(E.store(reg, 0x8000)).rsp
    return (r.status, r.cause) == (MC, C.C_ECC_UE)


@pytest.mark.parametrize("config", [0, 1])
@pytest.mark.parametrize("writer", ["FMA", "MVVV"])
def test_saved_damaged_word_makes_the_trap_mcheck(config, writer):
    m = _model(config, lane=1 if config == 0 else 0)
    t = _trap(m)
    w = (E.fma(C.ADD, DST, SRC_A, SRC_B) if writer == "FMA"
         else E.misc(C.MVVV, DST, 0, SRC_A))
    q = _flushed(m, w)
    r = m.flushed_writes_saved([q])
    assert (r.status, r.cause, r.flags, r.elem, r.htag, r.seq) == (
        MC, C.C_ECC_UE, 0, 0, t.htag, t.seq)
    assert _unspec(m, SLOW) and _unspec(m, DST)
    assert _store_mchecks(m)  # the restore wrote the damaged word back


def test_without_the_call_the_trap_stays():
    m = _model()
    t = _trap(m)
    _flushed(m, E.fma(C.ADD, DST, SRC_A, SRC_B))
    assert m.trapped and m._trap[0] == t
    assert not _unspec(m, SLOW)


def test_clean_saved_values_leave_the_trap():
    m = _model()
    t = _trap(m)
    q = _flushed(m, E.fma(C.ADD, SPARE, SRC_A, SRC_B))  # v8 holds no damaged word
    assert m.flushed_writes_saved([q]) == t
    assert not _unspec(m, SLOW) and not _unspec(m, SPARE)


def test_flushed_reader_before_the_writer_does_not_stop_the_replay():
    """MISC MVVV v8 = v4 reads the damaged word (it would machine-check);
    the writer of v4 behind it still saved the damaged old value."""
    m = _model()
    t = _trap(m)
    _flushed(m, E.misc(C.MVVV, SPARE, 0, DST))
    q = _flushed(m, E.fma(C.ADD, DST, SRC_A, SRC_B))
    r = m.flushed_writes_saved([q])
    assert (r.status, r.cause, r.elem, r.seq) == (MC, C.C_ECC_UE, 0, t.seq)


def test_old_value_is_the_state_before_the_named_writer():
    """An older flushed writer of v4 that the caller does not name rewrote
    the damaged word: the named writer saved a clean value."""
    m = _model()
    t = _trap(m)
    _flushed(m, E.misc(C.MVVV, DST, 0, SRC_B))
    q = _flushed(m, E.fma(C.ADD, DST, SRC_A, SRC_B))
    assert m.flushed_writes_saved([q]) == t
    m2 = _model()
    _trap(m2)
    q1 = _flushed(m2, E.misc(C.MVVV, DST, 0, SRC_B))
    q2 = _flushed(m2, E.fma(C.ADD, DST, SRC_A, SRC_B))
    assert m2.flushed_writes_saved([q1, q2]).status == MC


@pytest.mark.parametrize("lane", [0, 1, 2])
def test_writer_under_a_flushed_setvl(lane):
    """The divide is stamped with the flushed SETVL's VL 2: it writes beat 0
    of v4 (lane word 0 only; lane words 1 and up are past VL and keep their
    old values, saved with the beat)."""
    m = _model(lane=lane)
    t = _trap(m)
    _flushed(m, E.setvl(2, 32, 1))
    q = _flushed(m, E.div(C.DIV, DST, SRC_A, SRC_B))
    _flushed(m, E.setvl(m.g.vlen // 32, 32, 1))
    _flushed(m, E.misc(C.MVVV, SPARE, 0, DST))
    r = m.flushed_writes_saved([q])
    assert (r.status, r.cause, r.elem, r.seq) == (MC, C.C_ECC_UE, 0, t.seq)
    assert m.vl == m.g.vlen // 32  # the model's configuration is not the replay's


def test_writer_past_the_damaged_beat():
    """At VL 2 a writer of v4 touches beat 0 only in the main configuration;
    a damaged word of beat 1 is not in what it saved."""
    m = _model()
    m.ue_words = {(DST, 1, 0)}
    t = _trap(m)
    _flushed(m, E.setvl(2, 32, 1))
    q = _flushed(m, E.fma(C.ADD, DST, SRC_A, SRC_B))
    assert m.flushed_writes_saved([q]) == t


def test_fp_trap_keeps_its_flags_and_element():
    m = _model()
    m.execute(E.settrap(C.NX))
    for i in range(m.g.vlen // 32):  # 1 + 2^-30 is inexact from element 3 on
        m.set_elem(m.vrf, SRC_B, i, 32, 0x30800000 if i >= 3 else 0)
        m.set_elem(m.vrf, SRC_A, i, 32, 0x3F800000)
    t = m.execute(E.fma(C.ADD, SPARE, SRC_A, SRC_B)).rsp
    assert (t.status, t.cause, t.elem) == (TRAP, C.C_FP, 3) and t.flags & C.NX
    q = _flushed(m, E.misc(C.MVVV, DST, 0, SRC_A))
    r = m.flushed_writes_saved([q])
    assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, t.flags, 3)
    assert _unspec(m, SPARE) and _unspec(m, DST)


def test_refusals():
    m = _model()
    with pytest.raises(ValueError):
        m.flushed_writes_saved([])  # not trapped
    t = _trap(m)
    with pytest.raises(ValueError):
        m.flushed_writes_saved([t.seq])  # the trapping command is not flushed behind itself
    qs = _flushed(m, E.store(DST, 0x8000))
    qc = _flushed(m, E.setvl(3, 32, 1))
    for q in (qs, qc):
        with pytest.raises(ValueError):
            m.flushed_writes_saved([q])  # writes no register
    q = _flushed(m, E.fma(C.ADD, DST, SRC_A, SRC_B))
    m.execute(E.clrtrap())
    with pytest.raises(ValueError):
        m.flushed_writes_saved([q])  # no longer trapped
    m2 = _model()
    r = m2.execute(E.store(DST, 0x8000)).rsp  # a machine check, not a trap
    assert r.status == MC
    q2 = _flushed(m2, E.fma(C.ADD, DST, SRC_A, SRC_B))
    with pytest.raises(ValueError):
        m2.flushed_writes_saved([q2])
    m3 = _model()
    _trap(m3)
    m3.machine_check_last(C.C_AXI_TIMEOUT)  # the trapping load machine-checks instead
    q3 = _flushed(m3, E.fma(C.ADD, DST, SRC_A, SRC_B))
    with pytest.raises(ValueError):
        m3.flushed_writes_saved([q3])
