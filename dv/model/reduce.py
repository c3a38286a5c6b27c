"""Reductions of the FMA class (programming model, Reductions).

Functions (FMA class): 12 REDUSUM (unordered sum, in the tree order below),
13 REDOSUM (ordered sum), 14 REDMAX and 15 REDMIN (maximumNumber and
minimumNumber as MISC MAX and MIN define them). The source is the VS2 group
(its VL elements), the seed is element 0 of register VS1, the result is
written to element 0 of VD; the rest of VD keeps its value. With WIDEN
(REDUSUM and REDOSUM only) the sources are FP16 or BF16 (FMT), converted
exactly to FP32, and the seed, every add and the result are FP32. VL = 0:
VD is unchanged, no flags, an OK response.

Tree order (REDUSUM, REDMAX, REDMIN), with E = BEAT_BITS / W elements per
beat and P = 64 / W per lane word, W the width of the adds (32 with WIDEN,
else SEW): element i sits in beat i div E at position i mod E (lane
(i mod E) div P, position (i mod E) mod P inside the lane word). An element
is active when i < VL. combine(x, y) is the rounded x + y (or the maximum
or minimum) when both are active, the active one when one is, inactive when
neither; the lower index is the first operand.

- Stage A, beats: n = the smallest power of two >= the beats touched; while
  n > 1: h = n / 2, beat b (b < h) = combine(beat b, beat b + h) at every
  position, n = h.
- Stage B, lanes: for d = LANES / 2, ..., 1: lane l (l < d) =
  combine(lane l, lane l + d) at every position of the lane word.
- Stage C, inside the lane word: for d = P / 2, ..., 1: position p (p < d) =
  combine(position p, position p + d).
- Stage D: result = combine(seed, total).

Ordered: acc = seed; for i = 0 .. VL - 1: acc = acc + element i.

Every add is one rounding in the instruction's mode through fparith (FP64,
FP32, FP16 by softfloatpy; BF16 by the exact path, checked against ml-dtypes
in RNE). The widening is exact and raises no flag: a signaling NaN stays
signaling (its payload shifted into the FP32 fraction), so the add that
takes it raises NV. The flags are the OR of the flags of every add or
compare, the seed's included. An enabled trap reports cause FP, element 0
and the instruction's flags.

Legality beyond the common rules: VSCALAR is illegal (the frame still has
the one scalar beat the FMA class takes with VSCALAR); WIDEN only with
REDUSUM and REDOSUM, FMT FP16 or BF16, SEW 16 and LMUL at most 4; FMT
matches SEW; VS2 aligned to LMUL; VS1 and VD need no alignment and may
overlap the sources.
"""

from . import consts as C
from . import fparith as F

REDUSUM, REDOSUM, REDMAX, REDMIN = 12, 13, 14, 15
FUNCTS = (REDUSUM, REDOSUM, REDMAX, REDMIN)
NAMES = {REDUSUM: "REDUSUM", REDOSUM: "REDOSUM", REDMAX: "REDMAX", REDMIN: "REDMIN"}


def is_reduction(cls, funct):
    return cls == C.CLS_FMA and funct in FUNCTS


class Combiner:
    """combine() of one reduction: the add (or compare) in format fmt and
    rounding mode rm; counts the operations and ORs their flags. Inactive
    operands are None."""

    def __init__(self, funct, fmt, rm):
        self.funct = funct
        self.fmt = fmt
        self.rm = rm
        self.flags = 0
        self.ops = 0
        self.trace = None  # list of (x, y, result) when a self-test asks for it

    def __call__(self, x, y):
        if x is None:
            return y
        if y is None:
            return x
        if self.funct in (REDUSUM, REDOSUM):
            r, fl = F.add2(self.fmt, x, y, self.rm)
        else:
            r, fl = F.minmax(self.fmt, self.funct == REDMAX, x, y)
        self.flags |= fl
        self.ops += 1
        if self.trace is not None:
            self.trace.append((x, y, r))
        return r


def fold_beats(comb, elems, nlanes, width):
    """Stage A of the tree order: the beats of elems (index order, width
    bits, nlanes 64-bit lanes; padded with None to a power of two) combined
    elementwise, halving the distance; returns the one beat left."""
    per_beat = 64 * nlanes // width
    vl = len(elems)
    nbeats = -(-vl // per_beat)
    n = 1
    while n < nbeats:
        n *= 2
    beats = [[elems[b * per_beat + p] if b * per_beat + p < vl else None
              for p in range(per_beat)] for b in range(n)]
    while n > 1:
        h = n // 2
        for b in range(h):
            beats[b] = [comb(x, y) for x, y in zip(beats[b], beats[b + h])]
        n = h
    return beats[0]


def tree(comb, elems, seed, nlanes, width):
    """Tree reduction of elems (the active elements, index order) of width
    bits over nlanes 64-bit lanes, then the seed: the result bits (the
    combiner collects the flags)."""
    per_lane = 64 // width
    # stage A: beats, halving the distance
    word = fold_beats(comb, elems, nlanes, width)
    # stage B: lanes, lane l with lane l + d
    d = nlanes // 2
    while d >= 1:
        for ln in range(d):
            for q in range(per_lane):
                lo, hi = ln * per_lane + q, (ln + d) * per_lane + q
                word[lo] = comb(word[lo], word[hi])
        d //= 2
    # stage C: positions inside lane 0
    d = per_lane // 2
    while d >= 1:
        for p in range(d):
            word[p] = comb(word[p], word[p + d])
        d //= 2
    # stage D: the seed
    return comb(seed, word[0])


def ordered(comb, elems, seed):
    acc = seed
    for e in elems:
        acc = comb(acc, e)
    return acc


def widen_exact(fmt, bits):
    """FP16 or BF16 bits converted exactly to FP32; a signaling NaN stays
    signaling (sign, all-ones exponent, fraction shifted up)."""
    if fmt == C.BF16:
        return (bits & 0xFFFF) << 16
    if (bits >> 10) & 0x1F == 0x1F and bits & 0x3FF:
        return ((bits >> 15) << 31) | (0xFF << 23) | ((bits & 0x3FF) << 13)
    r, fl = F.widen_to_f32(fmt, bits)
    assert fl == 0, "an exact conversion of a number raises no flag"
    return r


def reduce_values(funct, fmt, elems, seed, rm, nlanes, widen=False):
    """Result bits and flags of a reduction of the active elements elems
    (bit patterns of FMT) with seed (FMT, or FP32 with widen) on a datapath
    of nlanes lanes. Returns (result, flags, combiner)."""
    if widen:
        elems, afmt = [widen_exact(fmt, e) for e in elems], C.FP32
    else:
        afmt = fmt
    comb = Combiner(funct, afmt, rm)
    if funct == REDOSUM:
        r = ordered(comb, elems, seed)
    else:
        r = tree(comb, elems, seed, nlanes, C.FMT_WIDTH[afmt])
    return r, comb.flags, comb


def execute(m, frame, rm, out):
    """One reduction command on model m (OgvModel) after the common checks
    of _dispatch (frame form, reserved bits, unit present, RM): legality,
    machine checks, the result and the response fields
    (status, flags, cause, element, result)."""
    from .model import Illegal  # the model imports this module

    w = frame[0]
    funct = (w >> 4) & 0x3F
    vd, vs1, vs2 = (w >> 10) & 31, (w >> 15) & 31, (w >> 20) & 31
    fmt, vscal, widen = (w >> 28) & 3, (w >> 30) & 1, (w >> 31) & 1
    sew, lmul, vl = m.sew, m.lmul, m.vl
    if vscal:
        raise Illegal("VSCALAR on a reduction")
    if widen and (funct not in (REDUSUM, REDOSUM) or fmt not in (C.FP16, C.BF16)
                  or lmul > 4):
        raise Illegal("WIDEN on a reduction")
    if C.FMT_WIDTH[fmt] != sew:
        raise Illegal("FMT does not match SEW")
    if vs2 % lmul:
        raise Illegal(f"VS2 v{vs2} not aligned to {lmul}")
    sw = sew
    dw = 32 if widen else sew
    # the sources, the seed and the old vd beat 0 (the kept destination words,
    # read for the merge of element 0): any uncorrectable lane word of them
    # is a machine check (programming model, Machine checks; FMA pipe
    # chapter, Reductions)
    groups = [(vs2, vl, sw), (vs1, 1, dw), (vd, 1, dw)] if vl else []
    name = NAMES[funct] + (".W" if widen else "")
    if m._reads_ue(groups):
        m._take_residue()
        m._take_lc()
        out.kind = f"FMA.{name} ECC_UE"
        return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
    if vl and m._take_residue():
        m._take_lc()
        out.kind = f"FMA.{name} RESIDUE"
        return C.ST_MCHECK, 0, C.C_RESIDUE, 0, 0
    if vl and m._take_lc():
        out.kind = f"FMA.{name} LANE_CMP"
        return C.ST_MCHECK, 0, C.C_LANE_CMP, 0, 0
    out.kind = f"FMA.{name}"
    if vl == 0:
        return C.ST_OK, 0, 0, 0, 0
    m._note_reads(groups[:2], out.kind)  # the old vd bytes are kept or overwritten
    elems = [m.get_elem(vs2, i, sw) for i in range(vl)]
    seed = m.get_elem(vs1, 0, dw)
    r, flags, comb = reduce_values(funct, fmt, elems, seed, rm, m.g.nlanes, widen)
    out.fma_elems = comb.ops
    if flags & m.trap_en:
        return C.ST_TRAP, flags, C.C_FP, 0, 0
    m.set_elem(m.vrf, vd, 0, dw, r)
    m._written(vd, 1, dw)
    m._specify(vd, 1, dw)
    m.accrued |= flags
    return C.ST_OK, flags, 0, 0, 0
