"""Self-test of the model's merge-read machine checks: an uncorrectable lane
word of a writer's destination that the writer's merge read of its partial
last beat finds (programming model, Element layout and Machine checks; the
unit chapters say which words each unit reads), and the restore of a
trapping writer that finds a damaged word its merge did not read.

Every case damages lane word 1 of beat 0 of v4 (main configuration: four
lanes, elements 2 and 3 at SEW 32) or lane word 0 (safety-monitor
configuration: one lane, elements 0 and 1), and checks the writer's
response (status, cause, flags, element), the register file afterwards and
the next full reader of v4.

Run: python -m pytest dv/model/test_merge_ue.py
"""

import struct

import pytest

from . import consts as C
from . import encode as E
from . import reduce as R
from .memory import MemImage
from .model import FDOT4, Geometry, MpuRegion, OgvModel

DST, SRC_A, SRC_B, IDX = 4, 6, 7, 8
MEM = 0x1000
ALL_TRAPS = C.NV | C.DZ | C.OF | C.UF | C.NX
MC, OK = C.ST_MCHECK, C.ST_OK


def _f32(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def _f16(x):
    return struct.unpack("<H", struct.pack("<e", x))[0]


def _f64(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def _model(config):
    g = Geometry.of_config(config)
    m = OgvModel(g, MemImage(1 << 16, g.beat_bytes))
    for i in range(64):  # clean memory: distinct FP32 values
        m.mem.write(MEM + 4 * i, _f32(1.5 + i).to_bytes(4, "little"))
    return m


def _prepare(m, sew, lane):
    """Sources with flags to raise (1/3 and 1 + 2^-30 are inexact), an old
    destination that differs from every result, then the damaged word."""
    vlmax = m.g.vlen // sew
    for i in range(vlmax):
        if sew == 16:
            a, b, d = _f16(1.0), _f16(3.0), _f16(-7.0)
        elif sew == 64:
            a, b, d = _f64(1.0), _f64(3.0), _f64(-7.0)
        else:
            a, b, d = _f32(1.0), _f32(3.0 if i % 2 else 2.0 ** -30), _f32(-7.0)
        m.set_elem(m.vrf, SRC_A, i, sew, a)
        m.set_elem(m.vrf, SRC_B, i, sew, b)
        m.set_elem(m.vrf, DST, i, sew, d)
        m.set_elem(m.vrf, DST + 1, i, sew, d)
    for i in range(m.g.vlen // 32):
        m.set_elem(m.vrf, IDX, i, 32, 4 * i)  # indexed load: unit-stride offsets
    m.inject_ecc_ue(DST, 0, lane)


def _fdot4(vd, vs1, vs2):
    return [E.vector_word(C.CLS_FMA, FDOT4, vd, vs1, vs2, C.RNE, C.FP32)]


# name, writer SEW, destination element width, frame
WRITERS = {
    "FMA ADD": (32, 32, E.fma(C.ADD, DST, SRC_A, SRC_B)),
    "FMA MUL": (32, 32, E.fma(C.MUL, DST, SRC_A, SRC_B)),
    "FMA MACC FP16": (16, 16, E.fma(C.MACC, DST, SRC_A, SRC_B, fmt=C.FP16)),
    "FMA ADD widening": (16, 32, E.fma(C.ADD, DST, SRC_A, SRC_B, fmt=C.FP16, widen=1)),
    "FMA MACC widening": (16, 32, E.fma(C.MACC, DST, SRC_A, SRC_B, fmt=C.FP16, widen=1)),
    "FDOT4": (32, 32, _fdot4(DST, SRC_A, SRC_B)),
    "MISC MVVV": (32, 32, E.misc(C.MVVV, DST, 0, SRC_B)),
    "MISC MAX": (32, 32, E.misc(C.MAX, DST, SRC_A, SRC_B)),
    "MISC CVT FP64 to FP32": (64, 32, E.misc(C.CVT, DST, 0, SRC_B, stype=C.T_FP64,
                                             dtype=C.T_FP32)),
    "DIV RDIV": (32, 32, E.div(C.RDIV, DST, SRC_A, SRC_B)),
    "DIV SQRT": (32, 32, E.div(C.SQRT, DST, 0, SRC_B)),
    "LOAD unit-stride": (32, 32, E.load(DST, MEM)),
    "LOAD strided": (32, 32, E.load(DST, MEM, funct=C.LS_STRIDED, stride=8)),
    "LOAD indexed": (32, 32, E.load(DST, MEM, funct=C.LS_INDEXED, vs2=IDX)),
    "LOAD segmented NF 2": (32, 32, E.seg_load(DST, MEM, nf=2)),
    "LOAD fault-only-first": (32, 32, E.seg_load(DST, MEM, fof=1)),
}

# (writer, VL, status alone, status with every trap enabled); VL makes the
# damaged lane word 1 partly active or wholly past VL (main configuration)
CASES = [
    # FMA: a partial beat reads the old destination beat whole (any lane word)
    ("FMA ADD", 3, MC, MC), ("FMA ADD", 2, MC, MC),
    ("FMA MUL", 3, MC, MC), ("FMA MUL", 1, MC, MC),
    ("FMA MACC FP16", 6, MC, MC), ("FMA MACC FP16", 4, MC, MC),
    ("FMA ADD widening", 3, MC, MC), ("FMA ADD widening", 2, MC, MC),
    ("FMA MACC widening", 3, MC, MC), ("FMA MACC widening", 2, MC, MC),
    ("FDOT4", 3, MC, MC), ("FDOT4", 2, MC, MC),
    # MISC: a lane word that keeps old bytes
    ("MISC MVVV", 3, MC, MC), ("MISC MVVV", 2, MC, MC),
    ("MISC MAX", 3, MC, MC), ("MISC MAX", 2, MC, MC),
    ("MISC CVT FP64 to FP32", 3, MC, MC), ("MISC CVT FP64 to FP32", 2, MC, MC),
    # DIV: read only with a partly active lane word; a wholly past one is left
    # unread and unwritten, and a trap's restore finds it
    ("DIV RDIV", 3, MC, MC), ("DIV RDIV", 2, OK, "restore"),
    ("DIV SQRT", 3, MC, MC), ("DIV SQRT", 2, OK, "restore"),
    # LOAD: only the partly active lane word is merged (no trap on a load)
    ("LOAD unit-stride", 3, MC, MC), ("LOAD unit-stride", 2, OK, OK),
    ("LOAD strided", 3, MC, MC), ("LOAD strided", 2, OK, OK),
    ("LOAD indexed", 3, MC, MC), ("LOAD indexed", 2, OK, OK),
    ("LOAD segmented NF 2", 3, MC, MC), ("LOAD segmented NF 2", 2, OK, OK),
    ("LOAD fault-only-first", 3, MC, MC), ("LOAD fault-only-first", 2, OK, OK),
]


def _run(m, name, vl, traps, lane=1):
    sew, dw, frame = WRITERS[name]
    _prepare(m, sew, lane)
    m.execute(E.setvl(vl, sew, 1))
    m.execute(E.settrap(ALL_TRAPS if traps else 0))
    m.before = bytes(m.vrf)  # the register file the writer finds
    return m.execute(frame).rsp, dw


def _next_reader_mchecks(m):
    """The next full reader of v4 (a store at VLMAX) finds the damaged word."""
    m.execute(E.clrtrap())
    m.execute(E.settrap(0))
    m.execute(E.setvl(m.g.vlen // 32, 32, 1))
    r = m.execute(E.store(DST, 0x8000)).rsp
    return (r.status, r.cause) == (MC, C.C_ECC_UE)


@pytest.mark.parametrize("name,vl,alone,trapping", CASES)
@pytest.mark.parametrize("traps", [False, True])
def test_merge_read_ue(name, vl, alone, trapping, traps):
    m = _model(0)
    r, dw = _run(m, name, vl, traps)
    before = m.before
    want = trapping if traps else alone
    rb = m.g.vreg_bytes
    if want == MC:
        # the writer's own machine check: zero flags, element 0; its
        # destination group is unspecified, no other register changes
        assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, 0, 0), r
        lo, n = m.dest_group(m._last[1])
        assert set(range(lo * rb, (lo + n) * rb)) <= m.vrf_unspec
        assert bytes(m.vrf) == before  # nothing written: the model keeps the old bytes
        assert (DST, 0, 1) in m.ue_words  # never written back under new check bits
        assert m.execute(E.misc(C.MVVV, 9, 0, SRC_A)).rsp.status == C.ST_FLUSHED
    elif want == "restore":
        # the trap (NX of element 1: 1/3, or the square root of 3) becomes
        # MCHECK ECC_UE with the trap's flags and element
        assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, C.NX, 1), r
        assert m.accrued == 0 and bytes(m.vrf) == before
    else:
        assert r.status == OK, r
        # elements below VL written, the rest kept; the damaged word (wholly
        # past VL) stays damaged for the next reader
        nbytes = vl * dw // 8
        base = DST * rb
        assert m.vrf[base + nbytes:base + rb] == before[base + nbytes:base + rb]
        assert m.vrf[base:base + nbytes] != before[base:base + nbytes]
        assert (DST, 0, 1) in m.ue_words
        assert _next_reader_mchecks(m)


def test_merge_read_ue_previously_missed():
    """The cases the model predicted OK before: an FMA that does not read VD
    and a load, each with the partly active damaged word."""
    for name in ("FMA ADD", "LOAD unit-stride", "DIV RDIV", "LOAD segmented NF 2"):
        m = _model(0)
        r, _ = _run(m, name, 3, False)
        assert (r.status, r.cause) == (MC, C.C_ECC_UE), name


def test_merge_read_ue_safety_config():
    """Safety-monitor configuration (one lane, a beat is one lane word): VL 1
    makes lane word 0 partly active for every writer (SEW 16 and 32, the
    widening and the narrowing destinations); every writer machine-checks on
    its merge read, with or without trap enables."""
    for name in WRITERS:
        for traps in (False, True):
            m = _model(1)
            r, _ = _run(m, name, 1, traps, lane=0)
            assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, 0, 0), (name, r)
            assert (DST, 0, 0) in m.ue_words and bytes(m.vrf) == m.before


def test_merge_read_ue_behind_older_load():
    """An older load in flight (of v12) changes nothing in program order: it
    completes OK and writes v12, the writer behind it machine-checks."""
    for name, vl in (("FMA ADD", 3), ("MISC MAX", 2), ("DIV RDIV", 3),
                     ("LOAD unit-stride", 3)):
        sew, _, frame = WRITERS[name]
        m = _model(0)
        _prepare(m, sew, 1)
        m.execute(E.setvl(m.g.vlen // 32, 32, 1))
        assert m.execute(E.load(12, MEM)).rsp.status == OK
        assert m.get_elem(12, 5, 32) == _f32(6.5)
        m.execute(E.setvl(vl, sew, 1))
        r = m.execute(frame).rsp
        assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, 0, 0), (name, r)


def test_merge_read_ue_words_read_per_unit():
    """Main configuration, VL 3 (lane word 1 partly active): a damaged lane
    word 0 (written whole) or 2 (wholly past VL) of the merged beat. FMA and
    DIV read the old beat whole and machine-check on either; MISC only on
    lane word 2 (it keeps old bytes); a load merges lane word 1 alone."""
    want = {"FMA ADD": (MC, MC), "DIV RDIV": (MC, MC), "MISC MVVV": (OK, MC),
            "LOAD unit-stride": (OK, OK)}
    for name, (st0, st2) in want.items():
        for lane, st in ((0, st0), (2, st2)):
            m = _model(0)
            r, _ = _run(m, name, 3, False, lane=lane)
            assert r.status == st, (name, lane, r)
            if st == OK:
                assert ((DST, 0, lane) in m.ue_words) == (lane == 2), (name, lane)


def test_segmented_second_field_and_fof_trim():
    """A segmented load merges each field group; a fault-only-first load
    merges at its trimmed length."""
    m = _model(0)
    _prepare(m, 32, 1)
    m.ue_words = {(DST + 1, 0, 1)}        # field 1's group, lane word 1
    m.execute(E.setvl(3, 32, 1))
    r = m.execute(E.seg_load(DST, MEM, nf=2)).rsp
    assert (r.status, r.cause) == (MC, C.C_ECC_UE)
    # VL 8 (beat 0 written whole) trimmed at element 3 by the MPU: field
    # length 3, so lane word 1 is merged
    m = _model(0)
    _prepare(m, 32, 1)
    base = 0x2000 - 12                    # elements 3.. in the next bus beat
    m.mpu = [MpuRegion(0, 0x1FFF, True, True)]
    m.execute(E.setvl(8, 32, 1))
    r = m.execute(E.seg_load(DST, base, fof=1)).rsp
    assert (r.status, r.cause) == (MC, C.C_ECC_UE), r
    assert m.vl == 8
    # trimmed at element 2: lane word 1 wholly past the length, not merged
    m = _model(0)
    _prepare(m, 32, 1)
    m.mpu = [MpuRegion(0, 0x1FFF, True, True)]
    m.execute(E.setvl(8, 32, 1))
    r = m.execute(E.seg_load(DST, 0x2000 - 8, fof=1)).rsp
    assert (r.status, r.result) == (OK, 2), r
    assert (DST, 0, 1) in m.ue_words


def test_load_trap_takes_no_merge():
    """A load that faults does not write its tail beat: TRAP, no merge."""
    m = _model(0)
    _prepare(m, 32, 1)
    m.mpu = [MpuRegion(0, 0x1FFF, True, True)]
    m.execute(E.setvl(3, 32, 1))
    r = m.execute(E.load(DST, 0x2000 - 4)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_PERM, 1)


def test_reduction_reads_old_vd_beat():
    """A reduction reads the old vd beat 0 (its kept destination words): an
    uncorrectable lane word there is a machine check, any lane."""
    for lane in (0, 1, 3):
        m = _model(0)
        _prepare(m, 32, lane)
        m.execute(E.setvl(16, 32, 1))
        r = m.execute(E.reduction(R.REDUSUM, DST, SRC_A, SRC_B)).rsp
        assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, 0, 0), lane
    m = _model(0)
    _prepare(m, 32, 1)
    m.ue_words = {(DST, 1, 1)}            # beat 1 of vd: not read
    m.execute(E.setvl(16, 32, 1))
    assert m.execute(E.reduction(R.REDUSUM, DST, SRC_A, SRC_B)).rsp.status == OK


def test_misc_trap_restore_finds_rewritten_word():
    """A trapping MISC writer that rewrote the damaged word whole (VL 4 of
    CVT FP64 to FP32: lane word 1 wholly active) saved it; the restore finds
    it: MCHECK ECC_UE with the trap's flags and element. A damaged word in a
    beat it does not write leaves the trap a TRAP."""
    sew, _, frame = WRITERS["MISC CVT FP64 to FP32"]
    m = _model(0)
    _prepare(m, sew, 1)
    for i in range(8):
        m.set_elem(m.vrf, SRC_B, i, 64, _f64(1.0 / 3.0) if i == 2 else _f64(0.5))
    m.execute(E.setvl(4, sew, 1))
    m.execute(E.settrap(C.NX))
    r = m.execute(frame).rsp
    assert (r.status, r.cause, r.flags, r.elem) == (MC, C.C_ECC_UE, C.NX, 2), r
    m.execute(E.clrtrap())
    m.ue_words = {(DST, 1, 0)}
    r = m.execute(frame).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_FP, 2), r
