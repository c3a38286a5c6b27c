"""Self-test of the reduction part of the reference model (dv/model/reduce.py)
against values checked by hand: the tree order of both configurations
(which operand pairs are combined, in which order), sums whose tree and
ordered results differ, flags, NaN and signed-zero rules of the maximum and
minimum, and the command-level rules (VL = 0, element 0 of VD, traps).

Run: python -m pytest dv/model/test_reduce.py
"""

import pytest

from . import consts as C
from . import encode as E
from . import reduce as R
from .memory import MemImage
from .model import Geometry, OgvModel

ONE32, TWO24 = 0x3F800000, 0x4B800000
MAX32 = 0x7F7FFFFF
QNAN32, SNAN32 = 0x7FC00000, 0x7FA00000


def pairs(elems, seed, nlanes, width):
    """The tree as nested tuples of element names: ('s', total) at the top."""
    def comb(x, y):
        if x is None:
            return y
        if y is None:
            return x
        return (x, y)
    return R.tree(comb, elems, seed, nlanes, width)


# --------------------------------------------------------------- tree order
def test_tree_order_four_lanes_fp32_two_beats():
    # 8 FP32 per beat, 2 per lane: beats (p, 8 + p), lanes at distance 2 then 1
    # (positions p and p + 4, then p and p + 2), then the two positions
    t = pairs(list(range(16)), "s", 4, 32)
    assert t == ("s", ((((0, 8), (4, 12)), ((2, 10), (6, 14))),
                       (((1, 9), (5, 13)), ((3, 11), (7, 15)))))


def test_tree_order_four_lanes_fp32_partial():
    # VL = 11: beat 1 holds elements 8, 9, 10; positions 3..7 pass alone
    t = pairs(list(range(11)), "s", 4, 32)
    assert t == ("s", ((((0, 8), 4), ((2, 10), 6)), (((1, 9), 5), (3, 7))))


def test_tree_order_four_lanes_three_beats():
    # FP64, VL = 9 (LMUL 4): beats touched 3 -> n = 4; beat 0 with beat 2
    # ((0, 8) at lane 0, the others alone), beat 1 with the empty beat 3, then
    # beat 0 with beat 1; one element per lane, no stage C
    t = pairs(list(range(9)), "s", 4, 64)
    assert t == ("s", ((((0, 8), 4), (2, 6)), ((1, 5), (3, 7))))


def test_tree_order_four_lanes_fp16_one_lane_word():
    # FP16, VL = 4: the four elements are lane 0's word; stage C at distance 2, 1
    t = pairs(list(range(4)), "s", 4, 16)
    assert t == ("s", ((0, 2), (1, 3)))


def test_tree_order_four_lanes_fp16_full_beat():
    # FP16, VL = 16: 4 per lane; lanes (l, l + 2), (l, l + 1); positions (p, p + 2)
    t = pairs(list(range(16)), "s", 4, 16)
    lane = lambda q: ((q, 8 + q), (4 + q, 12 + q))  # noqa: E731
    assert t == ("s", ((lane(0), lane(2)), (lane(1), lane(3))))


def test_tree_order_one_lane():
    # safety-monitor: one 64-bit lane per beat; FP32 VL = 8 (4 beats)
    t = pairs(list(range(8)), "s", 1, 32)
    assert t == ("s", (((0, 4), (2, 6)), ((1, 5), (3, 7))))
    # FP64 VL = 3: beats 3 -> n = 4
    assert pairs(list(range(3)), "s", 1, 64) == ("s", ((0, 2), 1))
    # VL = 1: the seed and element 0
    assert pairs([0], "s", 1, 64) == ("s", 0)
    # FP16 VL = 6: beat 0 (0..3), beat 1 (4, 5)
    assert pairs(list(range(6)), "s", 1, 16) == ("s", (((0, 4), 2), ((1, 5), 3)))


def test_widened_layout():
    # widening FP16 -> FP32 on four lanes: the widened group has 8 per beat
    elems = [0x3C00] * 8  # 1.0 in FP16
    r, fl, comb = R.reduce_values(R.REDUSUM, C.FP16, elems, 0, C.RNE, 4, widen=True)
    assert (r, fl, comb.ops) == (0x41000000, 0, 8)  # 8.0, seven adds in the tree + seed


# --------------------------------------------------------------- values
def test_tree_and_ordered_differ():
    # seed 1, elements 1, 2^24 (FP32, RNE)
    # ordered: (1 + 1) + 2^24 = 2^24 + 2 exactly
    # tree:    1 + (1 + 2^24) = 1 + 2^24 (rounded) = 2^24
    elems = [ONE32, TWO24]
    o = R.reduce_values(R.REDOSUM, C.FP32, elems, ONE32, C.RNE, 4)
    t = R.reduce_values(R.REDUSUM, C.FP32, elems, ONE32, C.RNE, 4)
    assert o[:2] == (0x4B800001, 0)
    assert t[:2] == (TWO24, C.NX)
    # RUP rounds both inexact adds up: tree 1 + 2^24 -> 2^24 + 2, + 1 -> 2^24 + 4
    t = R.reduce_values(R.REDUSUM, C.FP32, elems, ONE32, C.RUP, 4)
    assert t[:2] == (0x4B800002, C.NX)


def test_overflow_cancel_underflow():
    # MAX + MAX overflows in RNE: +inf, OF | NX; in RTZ: MAX
    assert R.reduce_values(R.REDOSUM, C.FP32, [MAX32], MAX32, C.RNE, 1)[:2] == (
        0x7F800000, C.OF | C.NX)
    assert R.reduce_values(R.REDOSUM, C.FP32, [MAX32], MAX32, C.RTZ, 1)[:2] == (
        MAX32, C.OF | C.NX)
    # 1.5 - 1.5 = +0, in RDN -0; no flags
    assert R.reduce_values(R.REDUSUM, C.FP32, [0xBFC00000], 0x3FC00000, C.RNE, 4)[:2] == (0, 0)
    assert R.reduce_values(R.REDUSUM, C.FP32, [0xBFC00000], 0x3FC00000, C.RDN, 4)[:2] == (
        0x80000000, 0)
    # smallest normal - smallest subnormal: exact subnormal, no UF (exact)
    assert R.reduce_values(R.REDOSUM, C.FP32, [0x80000001], 0x00800000, C.RNE, 1)[:2] == (
        0x007FFFFF, 0)
    # FP16 overflow: 65504 + 32 = 65536 -> inf in RNE (tie of 65504 and 65536 -> even)
    assert R.reduce_values(R.REDUSUM, C.FP16, [0x5000], 0x7BFF, C.RNE, 4)[:2] == (
        0x7C00, C.OF | C.NX)


def test_nan_and_infinity():
    # +inf + -inf in the tree: NV, canonical NaN
    r = R.reduce_values(R.REDUSUM, C.FP32, [0x7F800000, 0xFF800000], 0, C.RNE, 4)
    assert r[:2] == (QNAN32, C.NV)
    # signaling NaN element: NV; quiet NaN seed: no flag
    assert R.reduce_values(R.REDOSUM, C.FP32, [SNAN32], ONE32, C.RNE, 4)[:2] == (QNAN32, C.NV)
    assert R.reduce_values(R.REDOSUM, C.FP32, [ONE32], QNAN32, C.RNE, 4)[:2] == (QNAN32, 0)
    # FP16 signaling NaN widened: stays signaling (0x7FA00000), NV from the add
    assert R.widen_exact(C.FP16, 0x7D00) == 0x7FA00000
    assert R.widen_exact(C.FP16, 0xFC01) == 0xFF802000
    assert R.widen_exact(C.FP16, 0x0001) == 0x33800000  # 2^-24
    assert R.reduce_values(R.REDUSUM, C.FP16, [0x7D00], ONE32, C.RNE, 4, widen=True)[:2] == (
        QNAN32, C.NV)
    # BF16 signaling NaN widened (exact: an FP32 signaling NaN): NV from the add
    assert R.reduce_values(R.REDUSUM, C.BF16, [0x7FA0], ONE32, C.RNE, 4, widen=True)[:2] == (
        QNAN32, C.NV)


def test_flags_only_of_performed_combines():
    # REDUSUM, VL 4, seed 1: [qNaN, 1, inf, -inf] adds qNaN + inf and 1 + -inf,
    # then qNaN + -inf and the seed: inf + -inf is never added (no NV); with
    # [qNaN, 1, MAX, MAX] the adds are qNaN + MAX, 1 + MAX (NX), then NaNs: no
    # MAX + MAX (no OF); the same in both geometries and in FP16
    inf, ninf = 0x7F800000, 0xFF800000
    for nlanes in (4, 1):
        r = R.reduce_values(R.REDUSUM, C.FP32, [QNAN32, ONE32, inf, ninf], ONE32, C.RNE,
                            nlanes)
        assert r[:2] == (QNAN32, 0)
        r = R.reduce_values(R.REDUSUM, C.FP16, [0x7E00, 0x3C00, 0x7C00, 0xFC00], 0x3C00,
                            C.RNE, nlanes)
        assert r[:2] == (0x7E00, 0)
        r = R.reduce_values(R.REDUSUM, C.FP32, [QNAN32, ONE32, MAX32, MAX32], ONE32, C.RNE,
                            nlanes)
        assert r[:2] == (QNAN32, C.NX)
    # elements at or above VL take part in no compare: a signaling NaN there
    # raises nothing (REDMAX, VL 3 of a four-lane FP64 beat)
    snan64 = 0x7FF0000000000001
    r = R.reduce_values(R.REDMAX, C.FP64, [0x3FF0000000000000] * 3, 0, C.RNE, 4)
    assert r[1] == 0
    m = _model()
    m.execute(E.setvl(8, 64, 1))
    _fill(m, 4, [0x3FF0000000000000] * 3 + [snan64] * 5, 64)
    m.execute(E.setvl(3, 64, 1))
    rsp = m.execute(red(R.REDMAX, 6, 2, 4, fmt=C.FP64)).rsp
    assert (rsp.status, rsp.flags) == (C.ST_OK, 0)


def test_max_min_rules():
    # a quiet NaN loses; -0 < +0; two NaNs give the canonical NaN; sNaN: NV
    assert R.reduce_values(R.REDMAX, C.FP32, [QNAN32, 0xBF800000], 0xC0000000, C.RNE, 4)[:2] \
        == (0xBF800000, 0)
    assert R.reduce_values(R.REDMAX, C.FP32, [0x80000000], 0, C.RNE, 4)[:2] == (0, 0)
    assert R.reduce_values(R.REDMIN, C.FP32, [0], 0x80000000, C.RNE, 4)[:2] == (0x80000000, 0)
    assert R.reduce_values(R.REDMIN, C.FP32, [QNAN32, 0x7FC00001], 0x7FC12345, C.RNE,
                           4)[:2] == (QNAN32, 0)
    assert R.reduce_values(R.REDMIN, C.FP32, [SNAN32, ONE32], 0x40000000, C.RNE, 4)[:2] == (
        ONE32, C.NV)
    # BF16 and FP64
    assert R.reduce_values(R.REDMAX, C.BF16, [0x3F80, 0x4000, 0xC000], 0x3F00, C.RNE, 4)[:2] \
        == (0x4000, 0)
    assert R.reduce_values(R.REDMIN, C.FP64, [0x7FF0000000000000], 0xFFF0000000000000, C.RNE,
                           1)[:2] == (0xFFF0000000000000, 0)


def test_bf16_directed_mode():
    # BF16 1 + 2^-8 (0x3B80): RNE tie to 1.0, RUP 1 + 2^-7 (0x3F81)
    assert R.reduce_values(R.REDOSUM, C.BF16, [0x3B80], 0x3F80, C.RNE, 4)[:2] == (0x3F80, C.NX)
    assert R.reduce_values(R.REDOSUM, C.BF16, [0x3B80], 0x3F80, C.RUP, 4)[:2] == (0x3F81, C.NX)


# --------------------------------------------------------------- commands
def _model(cfg=0):
    g = Geometry.of_config(cfg)
    m = OgvModel(g, MemImage(1 << 16, g.beat_bytes))
    return m


def _fill(m, reg, elems, width):
    for i, v in enumerate(elems):
        m.set_elem(m.vrf, reg, i, width, v)


def red(funct, vd, vs1, vs2, fmt=C.FP32, rm=C.RNE, widen=0, htag=0):
    return [E.vector_word(C.CLS_FMA, funct, vd, vs1, vs2, rm, fmt, 0, widen, htag=htag)]


def test_command_result_in_element_zero():
    m = _model()
    m.execute(E.setvl(2, 32, 1))
    _fill(m, 4, [ONE32, TWO24], 32)
    _fill(m, 2, [ONE32, 0x12345678], 32)
    _fill(m, 6, [0xAAAAAAAA] * 16, 32)
    r = m.execute(red(R.REDOSUM, 6, 2, 4)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0)
    assert m.get_elem(6, 0, 32) == 0x4B800001
    assert all(m.get_elem(6, i, 32) == 0xAAAAAAAA for i in range(1, 16))
    r = m.execute(red(R.REDUSUM, 6, 2, 4)).rsp
    assert (r.status, r.flags) == (C.ST_OK, C.NX)
    assert m.get_elem(6, 0, 32) == TWO24
    assert m.accrued == C.NX


def test_command_vl_zero():
    m = _model()
    m.execute(E.setvl(0, 32, 1))
    _fill(m, 6, [0xAAAAAAAA] * 16, 32)
    _fill(m, 2, [SNAN32], 32)
    m.execute(E.settrap(C.NV))
    r = m.execute(red(R.REDUSUM, 6, 2, 4)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0)
    assert m.get_elem(6, 0, 32) == 0xAAAAAAAA


def test_command_trap_reports_element_zero():
    m = _model()
    m.execute(E.setvl(16, 32, 1))
    _fill(m, 4, [ONE32] * 15 + [MAX32], 32)
    _fill(m, 2, [MAX32], 32)
    _fill(m, 6, [0x55555555] * 16, 32)
    m.execute(E.settrap(C.OF))
    r = m.execute(red(R.REDUSUM, 6, 2, 4, htag=7)).rsp
    assert (r.status, r.cause, r.elem, r.flags) == (C.ST_TRAP, C.C_FP, 0, C.OF | C.NX)
    assert m.get_elem(6, 0, 32) == 0x55555555
    assert m.accrued == 0


def test_command_widening_writes_fp32():
    m = _model(1)
    m.execute(E.setvl(8, 16, 1))
    _fill(m, 4, [0x3C00] * 8, 16)          # eight FP16 ones
    _fill(m, 2, [0x3F000000], 32)          # FP32 seed 0.5
    _fill(m, 6, [0xBBBB] * 8, 16)
    r = m.execute(red(R.REDUSUM, 6, 2, 4, fmt=C.FP16, widen=1)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0)
    assert m.get_elem(6, 0, 32) == 0x41080000  # 8.5
    assert [m.get_elem(6, i, 16) for i in range(2, 8)] == [0xBBBB] * 6


@pytest.mark.parametrize("frame_fn", [
    lambda: red(R.REDMAX, 6, 2, 4, fmt=C.FP16, widen=1),        # WIDEN with MAX
    lambda: [E.vector_word(C.CLS_FMA, R.REDUSUM, 6, 2, 4, 0, C.FP32, 1, 0), 0],  # VSCALAR
    lambda: red(R.REDUSUM, 6, 2, 4, fmt=C.FP64),                # FMT does not match SEW
    lambda: red(R.REDUSUM, 6, 2, 4, fmt=C.FP16, widen=1),       # WIDEN at SEW 32
    lambda: red(R.REDUSUM, 6, 2, 3),                            # VS2 not aligned (LMUL 2)
])
def test_command_illegal(frame_fn):
    # (LMUL 2: VS2 4 is aligned, 3 is not)
    m = _model()
    m.execute(E.setvl(4, 32, 2))
    r = m.execute(frame_fn()).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)


def test_command_widening_lmul_and_alignment():
    m = _model()
    m.execute(E.setvl(10, 16, 8))
    r = m.execute(red(R.REDOSUM, 6, 2, 8, fmt=C.BF16, widen=1)).rsp
    assert (r.status, r.cause) == (C.ST_TRAP, C.C_ILLEGAL)  # WIDEN at LMUL 8
    m.execute(E.clrtrap())
    m.execute(E.setvl(10, 16, 4))
    # VS1 and VD unaligned and overlapping the source group: legal
    _fill(m, 4, [0x3F80] * 64, 16)                          # BF16 ones in v4..v7
    m.set_elem(m.vrf, 5, 0, 32, 0x3F800000)                 # FP32 seed 1.0 in v5[0]
    r = m.execute(red(R.REDOSUM, 5, 5, 4, fmt=C.BF16, widen=1)).rsp
    assert (r.status, r.flags) == (C.ST_OK, 0)
    assert m.get_elem(5, 0, 32) == 0x41300000               # 1 + 10 ones = 11.0
    assert m.get_elem(5, 2, 16) == 0x3F80                   # the rest of v5 kept


def _numpy_tree(vals, seed, nlanes, width, dtype):
    """The tree of the programming model written with numpy arrays and an
    activity mask (an independent formulation, hardware IEEE adds in RNE)."""
    import numpy as np
    e = 64 * nlanes // width
    p = 64 // width
    nb = -(-len(vals) // e)
    n = 1 << (nb - 1).bit_length()
    x = np.zeros(n * e, dtype=dtype)
    act = np.zeros(n * e, dtype=bool)
    x[:len(vals)] = vals
    act[:len(vals)] = True
    x, act = x.reshape(n, e), act.reshape(n, e)

    def comb(a, aa, b, ba):
        both = aa & ba
        return np.where(both, a + b, np.where(aa, a, b)), aa | ba

    while x.shape[0] > 1:
        h = x.shape[0] // 2
        x, act = comb(x[:h], act[:h], x[h:], act[h:])
    x, act = x[0].reshape(nlanes, p), act[0].reshape(nlanes, p)
    while x.shape[0] > 1:
        d = x.shape[0] // 2
        x, act = comb(x[:d], act[:d], x[d:], act[d:])
    x, act = x[0], act[0]
    while x.shape[0] > 1:
        d = x.shape[0] // 2
        x, act = comb(x[:d], act[:d], x[d:], act[d:])
    return dtype(seed) + x[0]


@pytest.mark.parametrize("nlanes", [4, 1])
def test_tree_matches_numpy_formulation(nlanes):
    import random

    import numpy as np
    rng = random.Random(7 + nlanes)
    for width, dtype, fmt in ((32, np.float32, C.FP32), (64, np.float64, C.FP64)):
        for _ in range(200):
            vl = rng.randint(1, 8 * 64 * nlanes * 2 // width)
            vals = np.array([rng.uniform(-1, 1) * 2.0 ** rng.randint(-30, 30)
                             for _ in range(vl)], dtype=dtype)
            seed = dtype(rng.uniform(-1, 1))
            bits = [int(v) for v in vals.view(np.uint32 if width == 32 else np.uint64)]
            sbits = int(np.array([seed], dtype=dtype).view(
                np.uint32 if width == 32 else np.uint64)[0])
            r, _, _ = R.reduce_values(R.REDUSUM, fmt, bits, sbits, C.RNE, nlanes)
            ref = _numpy_tree(vals, seed, nlanes, width, dtype)
            refb = int(np.array([ref], dtype=dtype).view(
                np.uint32 if width == 32 else np.uint64)[0])
            assert r == refb, (nlanes, width, vl)
