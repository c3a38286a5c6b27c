"""Later commands of the gate-level test's sequence (test plan,
Gate-level netlist test): FDOT4 (vector-vector and vector-scalar), FP8
conversions (a widening one, a narrowing one with SAT), a segmented load and
store, a fault-only-first load that trims at an MPU region boundary, the
scrubber's load with a planted single-bit error, the commands sent around
the quiesce request, and the tree and ordered reductions of the reduction
test.

Expected values are the reference model's; the checks here only make sure
that the model's expectations still hold what the sequence is written for
(a trim, a saturation), so that a change of the model or of the encodings
cannot leave the sequence without them."""

from env.ogv_cvt8_sweep import cvt8_frame
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E
from model import reduce as R
from model.model import MpuRegion

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
# first byte the MPU does not permit: inside the bus beat of elements 2 and 3 of the
# fault-only-first load (element 2 permitted, element 3 not)
FIRST_BAD = 0x6004
REGIONS = [(0x0000, FIRST_BAD - 1, RW)]
FOF_BASE = 0x5FF8  # elements 0 and 1 in the beat below FIRST_BAD's beat
FOF_HTAG = 0x20E
FOF_TRIM = 2  # the lowest element of the bus beat holding FIRST_BAD
SAT_HTAG = 0x209
SCRUB_REG = 0  # beat 0 of v0 is slot 0: the scrubber's first read after it is enabled
E4M3, E5M2 = 0, 1
FP32_BIG = 0x447A0000  # 1000.0: above the largest finite E4M3 (448), saturates


def fp8_finite(rng):
    """A random FP8 byte with the top exponent bit clear: finite in both
    formats (no E4M3 NaN, no E5M2 infinity or NaN)."""
    return rng.getrandbits(8) & 0xBF


def mpu_model(regions):
    return [MpuRegion(b, lim, bool(a & C.MPU_RD), bool(a & C.MPU_WR))
            for b, lim, a in regions if a & C.MPU_EN]


def later_frames(rng, geom):
    """Frames after the first sequence's FENCE; returns (frames, data, stored)."""
    vl = geom.vlen // 32  # 4 FP32 elements
    n8 = 4 * vl           # FP8 elements of one register
    a8, b8, acc, acc2 = 0x4000, 0x4100, 0x4200, 0x4300
    n32, seg, out = 0x4400, 0x4500, 0x5000
    data = {a8: bytes(fp8_finite(rng) for _ in range(n8)),
            b8: bytes(fp8_finite(rng) for _ in range(n8)),
            acc: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(vl)], 32),
            acc2: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(vl)], 32),
            n32: pack([FP32_BIG] + [rand_fp(C.FP32, rng, p_special=0, p_sub=0) & 0xBFFFFFFF
                                    for _ in range(vl - 1)], 32),
            seg: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(2 * vl)], 32),
            FOF_BASE: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(2)], 32)}
    scalar8 = int.from_bytes(bytes(fp8_finite(rng) for _ in range(4)), "little")
    frames = [
        # FDOT4: E4M3 x E5M2 vector-vector into v12, E5M2 scalar x E4M3 into v13
        E.setvl_any(n8, 8, 1, htag=0x200),
        E.seg_load(10, a8, sew=8, htag=0x201),
        E.seg_load(11, b8, sew=8, htag=0x202),
        E.setvl(vl, 32, 1, htag=0x203),
        E.load(12, acc, sew=32, htag=0x204),
        E.load(13, acc2, sew=32, htag=0x205),
        E.fdot4(12, 10, 11, fa=E4M3, fb=E5M2, htag=0x206),
        E.fdot4(13, 0, 10, fa=E5M2, fb=E4M3, scalar=scalar8, htag=0x207),
        E.store(12, out, sew=32, htag=0x208),
        # FP8 conversions: FP32 to E4M3 with SAT (element 0 saturates), E4M3 to FP16
        E.load(16, n32, sew=32, htag=0x20F),
        cvt8_frame(17, 16, C.T_FP32, 0, E4M3, sat=1, htag=SAT_HTAG),
        E.setvl_any(vl, 8, 1, htag=0x20A),
        E.seg_store(17, out + 0x100, sew=8, htag=0x20B),
        cvt8_frame(14, 10, 0, C.T_FP16, E4M3, htag=0x20C),
        E.setvl(vl, 16, 1, htag=0x20D),
        E.seg_store(14, out + 0x200, sew=16, htag=0x210),
        E.setvl(vl, 32, 1, htag=0x211),
        E.store(13, out + 0x300, sew=32, htag=0x212),
        # segmented load and store, NF 2: fields in v20 and v21
        E.seg_load(20, seg, sew=32, nf=2, htag=0x217),
        E.seg_store(20, out + 0x600, sew=32, nf=2, htag=0x218),
        E.store(20, out + 0x700, sew=32, htag=0x219),
        E.store(21, out + 0x800, sew=32, htag=0x21A),
        # fault-only-first load across the MPU boundary: OK, VL trimmed
        E.seg_load(22, FOF_BASE, sew=32, fof=1, htag=FOF_HTAG),
        E.store(22, out + 0x900, sew=32, htag=0x21B),
        E.setvl(vl, 32, 1, htag=0x21C),
        E.fence(htag=0x21D)]
    stored = [(out, vl * 4), (out + 0x100, vl), (out + 0x200, vl * 2),
              (out + 0x300, vl * 4), (out + 0x600, vl * 8), (out + 0x700, vl * 4),
              (out + 0x800, vl * 4), (out + 0x900, vl * 4)]
    return frames, data, stored


def scrub_frames(rng, geom):
    """The load whose first lane-0 word the armed SAF_INJECT stores with one
    flipped bit (beat 0 of v0, slot 0)."""
    vl = geom.vlen // 32
    src = 0x4800
    data = {src: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(vl)], 32)}
    frames = [E.load(SCRUB_REG, src, sew=32, htag=0x300),
              E.fence(htag=0x301)]
    return frames, data


def quiesce_frames(geom):
    """Commands around the quiesce request: v0 (corrected by the scrubber) is
    read by an ADD and stored."""
    vl = geom.vlen // 32
    out = 0x5C00
    frames = [E.fma(C.ADD, 25, SCRUB_REG, 1, fmt=C.FP32, htag=0x400),
              E.store(SCRUB_REG, out, sew=32, htag=0x401),
              E.load(26, 0x1000, sew=32, htag=0x402),
              E.fma(C.MUL, 27, 26, 25, fmt=C.FP32, htag=0x403),
              E.store(25, out + 0x100, sew=32, htag=0x404),
              E.store(27, out + 0x200, sew=32, htag=0x405),
              E.fence(htag=0x406)]
    stored = [(out, vl * 4), (out + 0x100, vl * 4), (out + 0x200, vl * 4)]
    return frames, stored


def check_later(expected, mem, errors):
    """The model's responses hold the trim and the saturation the sequence is
    written for."""
    by_tag = {r.htag: r for r in expected}
    fof = by_tag.get(FOF_HTAG)
    if fof is None or fof.status != C.ST_OK or fof.result != FOF_TRIM:
        errors.append(f"model: fault-only-first load {fof}, intended OK with VL {FOF_TRIM}")
    sat = by_tag.get(SAT_HTAG)
    if sat is None or sat.status != C.ST_OK:
        errors.append(f"model: saturating conversion {sat}, intended OK")
    if mem.read(0x5100, 1) != b"\x7e":
        errors.append(f"model: E4M3 of 1000.0 with SAT {mem.read(0x5100, 1).hex()}, "
                      f"intended 7e (448)")


def reduction_frames(rng, geom):
    """A tree (REDUSUM) and an ordered (REDOSUM) FP32 sum of a loaded register
    with the seed in element 0 of another, into element 0 of two loaded
    destinations (the rest undisturbed), both stored; returns (frames, data,
    stored)."""
    vl = geom.vlen // 32
    seed, src, d1, d2, out = 0x4000, 0x4100, 0x4200, 0x4300, 0x5000
    data = {a: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(vl)], 32)
            for a in (seed, src, d1, d2)}
    frames = [E.setvl(vl, 32, 1, htag=0x500),
              E.load(1, seed, sew=32, htag=0x501),
              E.load(2, src, sew=32, htag=0x502),
              E.load(5, d1, sew=32, htag=0x503),
              E.load(6, d2, sew=32, htag=0x504),
              E.reduction(R.REDUSUM, 5, 1, 2, fmt=C.FP32, htag=0x505),
              E.reduction(R.REDOSUM, 6, 1, 2, fmt=C.FP32, htag=0x506),
              E.store(5, out, sew=32, htag=0x507),
              E.store(6, out + 0x100, sew=32, htag=0x508),
              E.fence(htag=0x509)]
    stored = [(out, vl * 4), (out + 0x100, vl * 4)]
    return frames, data, stored
