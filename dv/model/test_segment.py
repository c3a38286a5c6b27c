"""Self-test of the model's segmented and fault-only-first accesses
(segment.py) against values worked out by hand from the programming model.

Memory holds byte a & 0xFF at address a, so every expected element below is
read off the address of its bytes. Run with dv/model/test_model.py (which
imports these tests)."""

from . import consts as C
from . import encode as E
from .memory import MemImage
from .model import Geometry, MpuRegion, OgvModel


def _model(config=0):
    g = Geometry.of_config(config)
    mem = MemImage(1 << 16, g.beat_bytes)
    mem.write(0, bytes(a & 0xFF for a in range(1 << 16)))
    return OgvModel(g, mem)


def _regs(m, reg, n):
    return bytes(m.reg_bytes(reg, n))


def test_unit_nf3_sew16_unaligned():
    m = _model()
    assert m.execute(E.setvl(5, 16, 1)).rsp.result == 5
    old = _regs(m, 3, 3)
    r = m.execute(E.seg_load(3, 0x101, sew=16, nf=3)).rsp
    assert (r.status, r.result) == (C.ST_OK, 0)
    # segment i at 0x101 + 6i, field f at + 2f
    assert [m.get_elem(3, i, 16) for i in range(5)] == [0x0201, 0x0807, 0x0E0D, 0x1413,
                                                        0x1A19]
    assert [m.get_elem(4, i, 16) for i in range(5)] == [0x0403, 0x0A09, 0x100F, 0x1615,
                                                        0x1C1B]
    assert [m.get_elem(5, i, 16) for i in range(5)] == [0x0605, 0x0C0B, 0x1211, 0x1817,
                                                        0x1E1D]
    # elements 5 and above keep their old values (tail undisturbed)
    vb = m.g.vreg_bytes
    for k in range(3):
        assert _regs(m, 3 + k, 1)[10:] == old[k * vb + 10:(k + 1) * vb]


def test_strided_nf2_sew32_negative_and_zero_stride():
    m = _model()
    m.execute(E.setvl(3, 32, 2))
    # LMUL 2: fields in v8 and v10; segments at 0x400, 0x3F0, 0x3E0
    r = m.execute(E.seg_load(8, 0x400, sew=32, nf=2, funct=C.LS_STRIDED, stride=-16)).rsp
    assert r.status == C.ST_OK
    assert [m.get_elem(8, i, 32) for i in range(3)] == [0x03020100, 0xF3F2F1F0, 0xE3E2E1E0]
    assert [m.get_elem(10, i, 32) for i in range(3)] == [0x07060504, 0xF7F6F5F4, 0xE7E6E5E4]
    # a zero stride store: every segment goes to 0x800; the last one stays
    m.set_elem(m.vrf, 8, 2, 32, 0x11223344)
    m.set_elem(m.vrf, 10, 2, 32, 0x55667788)
    assert m.execute(E.seg_store(8, 0x800, sew=32, nf=2, funct=C.LS_STRIDED,
                                 stride=0)).rsp.status == C.ST_OK
    assert m.mem.read(0x800, 8) == bytes([0x44, 0x33, 0x22, 0x11, 0x88, 0x77, 0x66, 0x55])


def test_unit_store_nf4_sew64_interleaves():
    m = _model(1)
    m.execute(E.setvl(2, 64, 1))
    for f in range(4):
        for i in range(2):
            m.set_elem(m.vrf, 4 + f, i, 64, 0x1000 * f + i + 1)
    assert m.execute(E.seg_store(4, 0x2003, sew=64, nf=4)).rsp.status == C.ST_OK
    got = [int.from_bytes(m.mem.read(0x2003 + 8 * k, 8), "little") for k in range(8)]
    assert got == [0x1, 0x1001, 0x2001, 0x3001, 0x2, 0x1002, 0x2002, 0x3002]
    assert m.mem.read(0x2043, 1) == bytes([0x43])  # past the last field


def test_sew8_segmented():
    m = _model()
    assert m.execute(E.setvl_any(1000, 8, 1)).rsp.result == 64  # VLMAX = 512 / 8
    m.execute(E.setvl_any(4, 8, 1))
    r = m.execute(E.seg_load(0, 0x7FE, sew=8, nf=8)).rsp
    assert r.status == C.ST_OK
    # segment i at 0x7FE + 8i, field f at + f: element i of v<f> is byte 0x7FE + 8i + f
    assert [m.get_elem(7, i, 8) for i in range(4)] == [0x05, 0x0D, 0x15, 0x1D]
    assert [m.get_elem(0, i, 8) for i in range(4)] == [0xFE, 0x06, 0x0E, 0x16]


def test_legality():
    m = _model()
    m.execute(E.setvl(4, 32, 4))

    def status(frame):
        r = m.execute(frame).rsp
        m.execute(E.clrtrap())
        return r.status, r.cause

    ill = (C.ST_TRAP, C.C_ILLEGAL)
    assert status(E.seg_load(0, 0x100, nf=2)) == (C.ST_OK, 0)       # 8 registers
    assert status(E.seg_load(0, 0x100, nf=3)) == ill                 # 12 registers
    assert status(E.seg_load(28, 0x100, nf=2)) == ill                # past v31
    m.execute(E.setvl(4, 32, 1))
    assert status(E.seg_load(29, 0x100, nf=3)) == (C.ST_OK, 0)      # v29..v31
    assert status(E.seg_load(30, 0x100, nf=3)) == ill
    assert status(E.seg_load(0, 0x100, nf=2, funct=C.LS_INDEXED)) == ill
    assert status(E.seg_store(0, 0x100, nf=2, funct=C.LS_INDEXED)) == ill
    assert status(E.seg_load(0, 0x100, fof=1, funct=C.LS_STRIDED, stride=4)) == ill
    assert status(E.seg_store(0, 0x100, fof=1)) == ill
    assert status(E.seg_load(0, 0x100, nf=8, fof=1)) == (C.ST_OK, 0)
    w = E.seg_load(0, 0x100, nf=2)
    assert status([w[0] | 1 << 44, w[1]]) == ill                     # reserved bit 44


def test_faults_lowest_segment():
    m = _model()
    m.execute(E.setvl(8, 16, 1))
    # NF 4, SEW 16: 8-byte segments from 0x1F0; 0x200 (bus beat) answers SLVERR
    m.mem.rd_err[0x200] = C.RESP_SLVERR
    old = _regs(m, 0, 4)
    r = m.execute(E.seg_load(0, 0x1F0, sew=16, nf=4)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_SLVERR, 2)
    assert _regs(m, 0, 4) == old  # a trapping load leaves no trace
    m.execute(E.clrtrap())
    # MPU: read permission up to 0x217 only; the read error at segment 2 is lower
    m.mpu = [MpuRegion(0, 0x217, True, True)]
    r = m.execute(E.seg_load(0, 0x1F0, sew=16, nf=4)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_SLVERR, 2)
    m.execute(E.clrtrap())
    # same segment: field 0 (element 8) in the failing beat, field 3 (element
    # 11) not permitted: the lower element's read error wins
    m.mpu = [MpuRegion(0, 0x205, True, True)]
    r = m.execute(E.seg_load(0, 0x1F0, sew=16, nf=4)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_SLVERR, 2)
    m.execute(E.clrtrap())
    # field 0 of segment 2 (element 8) not permitted and in the failing beat:
    # at one element the access fault wins
    m.mpu = [MpuRegion(0, 0x1FF, True, True)]
    r = m.execute(E.seg_load(0, 0x1F0, sew=16, nf=4)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_PERM, 2)
    m.execute(E.clrtrap())
    m.mem.rd_err.clear()
    # strided: segment 1 at 0x106 is misaligned for SEW 32
    m.mpu = []
    m.execute(E.setvl(4, 32, 1))
    r = m.execute(E.seg_load(0, 0x100, nf=2, funct=C.LS_STRIDED, stride=6)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_MISALIGNED, 1)
    m.execute(E.clrtrap())
    # store: write permission ends at 0x10F; NF 2 SEW 32 segment 2 at 0x110
    m.mpu = [MpuRegion(0, 0x10F, True, True), MpuRegion(0x110, 0xFFFF, True, False)]
    before = m.mem.read(0x100, 0x20)
    r = m.execute(E.seg_store(0, 0x100, nf=2)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_STORE_PERM, 2)
    assert m.mem.read(0x100, 0x20) == before


def test_fault_only_first():
    m = _model()
    m.execute(E.setvl(8, 32, 1))
    m.mpu = [MpuRegion(0, 0x1FF, True, True)]
    old = _regs(m, 2, 1)
    r = m.execute(E.seg_load(2, 0x1F0, fof=1, htag=5)).rsp
    # elements at 0x1F0..0x1FC are permitted, element 4 at 0x200 is not
    assert (r.status, r.result, r.htag) == (C.ST_OK, 4, 5)
    assert m.vl == 4
    assert [m.get_elem(2, i, 32) for i in range(4)] == [0xF3F2F1F0, 0xF7F6F5F4, 0xFBFAF9F8,
                                                        0xFFFEFDFC]
    assert _regs(m, 2, 1)[16:] == old[16:]
    # the next command sees VL 4 without a SETVL
    assert m.execute(E.store(2, 0x100, sew=32)).rsp.status == C.ST_OK
    assert m.mem.read(0x100, 20) == bytes([0xF0, 0xF1, 0xF2, 0xF3, 0xF4, 0xF5, 0xF6, 0xF7,
                                           0xF8, 0xF9, 0xFA, 0xFB, 0xFC, 0xFD, 0xFE, 0xFF,
                                           0x10, 0x11, 0x12, 0x13])
    # nothing trimmed: the result is the VL in effect
    assert m.execute(E.seg_load(2, 0x100, fof=1)).rsp.result == 4
    # segmented: NF 2 from 0x1F8 trims at segment 1 (0x200)
    m.execute(E.setvl(8, 32, 1))
    r = m.execute(E.seg_load(4, 0x1F8, nf=2, fof=1)).rsp
    assert (r.status, r.result, m.vl) == (C.ST_OK, 1, 1)
    assert (m.get_elem(4, 0, 32), m.get_elem(5, 0, 32)) == (0xFBFAF9F8, 0xFFFEFDFC)
    # a fault on element 0 traps as usual
    m.execute(E.setvl(8, 32, 1))
    r = m.execute(E.seg_load(2, 0x200, fof=1)).rsp
    assert (r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_PERM, 0)
    assert m.vl == 8
    m.execute(E.clrtrap())
    # a read error on a later element trims too
    m.mpu = []
    m.mem.rd_err[0x400] = C.RESP_DECERR
    r = m.execute(E.seg_load(2, 0x3F8, fof=1)).rsp
    assert (r.status, r.result, m.vl) == (C.ST_OK, 2, 2)
    # suppressed OK: no response, VL still trimmed
    m.execute(E.setvl(8, 32, 1))
    assert m.execute(E.seg_load(2, 0x3F4, fof=1, supp=1)).rsp is None
    assert m.vl == 3
    # the fault position is the bus beat: a byte at 0x210 is not permitted, so
    # the trim is at the lowest element of beat 0x200 (element 4), not 8
    m.mem.rd_err.clear()
    m.execute(E.setvl(16, 32, 1))
    m.mpu = [MpuRegion(0, 0x20F, True, True)]
    r = m.execute(E.seg_load(2, 0x1F0, fof=1)).rsp
    assert (r.status, r.result, m.vl) == (C.ST_OK, 4, 4)
    # the first faulting beat holds element 0: a trap, ELEM by the rule of
    # any load (element 3 holds the first byte not permitted)
    m.execute(E.setvl(8, 32, 1))
    r = m.execute(E.seg_load(2, 0x204, fof=1)).rsp
    assert (r.status, r.cause, r.elem, m.vl) == (C.ST_TRAP, C.C_LOAD_PERM, 3, 8)
    m.execute(E.clrtrap())
    # VL = 0: OK, RESULT 0
    m.execute(E.setvl(0, 32, 1))
    assert m.execute(E.seg_load(2, 0x204, fof=1)).rsp.result == 0
    m.mpu = []
    # a machine check (AXI timeout) undoes the load and keeps the old VL
    m.execute(E.setvl(8, 32, 1))
    m.execute(E.seg_load(2, 0x3F8, fof=1))
    r = m.machine_check_last(C.C_AXI_TIMEOUT)
    assert (r.status, m.vl) == (C.ST_MCHECK, 8)
