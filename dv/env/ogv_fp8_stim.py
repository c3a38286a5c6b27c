"""FDOT4 stimulus of the top-level tests: FP8 operand bytes (special codes,
subnormals, values near each other for cancellation), FP32 accumulators,
element cases of the programming model's FDOT4 special-case table, and a
sweep that builds the frames of a load (SEW 8 sources, SEW 32
accumulator), FDOT4, store (SEW 32) sequence.

Operands only: every expected value comes from the reference model
(dv/model/model.py, which takes the FDOT4 sums from dv/model/fp8.py)."""

from model import consts as C
from model import encode as E

from .ogv_stim import pack

E4M3, E5M2 = 0, 1
FP8_NAMES = ["E4M3", "E5M2"]
FORMAT_PAIRS = [(E4M3, E4M3), (E4M3, E5M2), (E5M2, E4M3), (E5M2, E5M2)]
RM_DYNAMIC = -1

# positive codes (both signs are drawn): zero, smallest and largest
# subnormal, smallest normal, one, largest finite, NaN (E5M2: infinity,
# signalling and quiet NaNs)
SPECIALS8 = {
    E4M3: [0x00, 0x01, 0x07, 0x08, 0x38, 0x7E, 0x7F],
    E5M2: [0x00, 0x01, 0x03, 0x04, 0x3C, 0x7B, 0x7C, 0x7D, 0x7E, 0x7F],
}
NAN8 = {E4M3: [0x7F], E5M2: [0x7D, 0x7E, 0x7F]}
ONE8 = {E4M3: 0x38, E5M2: 0x3C}
MAXFIN8 = {E4M3: 0x7E, E5M2: 0x7B}
INF8 = 0x7C  # E5M2 only
EXP_BITS = {E4M3: 4, E5M2: 5}
MAN_BITS = {E4M3: 3, E5M2: 2}

FLT_MAX, INF32, QNAN32, SNAN32 = 0x7F7FFFFF, 0x7F800000, 0x7FC00000, 0x7FA00000
SPECIALS32 = [0, 0x80000000, INF32, INF32 | 1 << 31, QNAN32, SNAN32, FLT_MAX,
              FLT_MAX | 1 << 31, 1, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000,
              0xBF800000]


def is_nan8(byte, fmt):
    b = byte & 0x7F
    return b == 0x7F if fmt == E4M3 else b > INF8


def is_inf8(byte, fmt):
    return fmt == E5M2 and byte & 0x7F == INF8


def is_finite8(byte, fmt):
    return not (is_nan8(byte, fmt) or is_inf8(byte, fmt))


def rand_fp8(fmt, rng, p_special=0.15, p_sub=0.15):
    """One FP8 byte: a special code, a subnormal, a value near one (sums that
    cancel and round), or any finite code."""
    r = rng.random()
    sign = rng.getrandbits(1) << 7
    eb, mb = EXP_BITS[fmt], MAN_BITS[fmt]
    if r < p_special:
        return sign | rng.choice(SPECIALS8[fmt])
    if r < p_special + p_sub:
        return sign | rng.randrange(1, 1 << mb)
    while True:
        if r < 0.6:
            bias = (1 << (eb - 1)) - 1
            byte = sign | ((bias + rng.randint(-3, 3)) << mb) | rng.getrandbits(mb)
        else:
            byte = sign | rng.randrange(0x80)
        if is_finite8(byte, fmt):
            return byte


def word8(bytes4):
    """Four FP8 bytes as the 32-bit word of one FDOT4 element (byte k is
    element 4i+k)."""
    return sum((b & 0xFF) << (8 * k) for k, b in enumerate(bytes4))


def rand_acc(rng, p_special=0.1):
    """An FP32 accumulator: special values, exponents near the products'
    (2^-34 .. 2^34), tiny and huge values, any bit pattern."""
    r = rng.random()
    sign = rng.getrandbits(1) << 31
    if r < p_special:
        return rng.choice(SPECIALS32)
    if r < 0.7:
        return sign | (rng.randint(127 - 36, 127 + 36) << 23) | rng.getrandbits(23)
    if r < 0.8:
        return sign | (rng.choice((0, 1, 2, 253, 254)) << 23) | rng.getrandbits(23)
    return rng.getrandbits(32)


def dot_elem(fa, fb, rng, kind):
    """(a word, b word, accumulator) of one FDOT4 element of a given kind:
    random: random operands; special: special codes among normal ones;
    cancel: products that cancel (p1 = -p0, p3 = -p2), with a zero, tiny or
    normal accumulator; zero: four zero products (signed zeros and zero
    times finite) and a signed zero or a non-zero accumulator; inf: infinite
    terms of one or both signs, inf x 0, a NaN beside them (E5M2 sources, or
    an infinite or NaN accumulator); overflow: the accumulator at the
    largest finite FP32 magnitude with large products of either sign; tiny:
    the accumulator subnormal or near 2^-126 beside the smallest products."""
    a = [rand_fp8(fa, rng) for _ in range(4)]
    b = [rand_fp8(fb, rng) for _ in range(4)]
    c = rand_acc(rng)
    if kind == "special":
        for _ in range(rng.randint(1, 3)):
            k = rng.randrange(4)
            a[k] = rand_fp8(fa, rng, p_special=1.0)
            b[k] = rand_fp8(fb, rng, p_special=0.7)
        c = rand_acc(rng, p_special=0.4)
    elif kind == "cancel":
        a = [rand_fp8(fa, rng, p_special=0) for _ in range(4)]
        b = [rand_fp8(fb, rng, p_special=0) for _ in range(4)]
        a[1], b[1] = a[0] ^ 0x80, b[0]
        if rng.random() < 0.6:
            a[3], b[3] = a[2], b[2] ^ 0x80
        c = rng.choice((0, 0x80000000, rng.getrandbits(23) | rng.getrandbits(1) << 31,
                        rand_acc(rng, 0)))
    elif kind == "zero":
        for k in range(4):
            if rng.random() < 0.5:
                a[k] = rng.getrandbits(1) << 7
                b[k] = rng.getrandbits(1) << 7 | (rand_fp8(fb, rng, p_special=0)
                                                  if rng.random() < 0.5 else 0)
            else:
                b[k] = rng.getrandbits(1) << 7
                a[k] = rng.getrandbits(1) << 7 | (rand_fp8(fa, rng, p_special=0)
                                                  if rng.random() < 0.5 else 0)
        if rng.random() < 0.5:  # every term of one sign
            s = rng.getrandbits(1)
            a = [x & 0x7F for x in a]
            b = [x & 0x7F for x in b]
            if s:
                a = [x | 0x80 for x in a]
            c = s << 31
        else:
            c = rng.choice((0, 0x80000000, rand_acc(rng)))
    elif kind == "inf":
        src = [k for k, f in ((0, fa), (1, fb)) if f == E5M2]
        for _ in range(rng.randint(1, 3)):
            k = rng.randrange(4)
            if src:
                side = rng.choice(src)
                ops = a if side == 0 else b
                ops[k] = INF8 | rng.getrandbits(1) << 7
                other = b if side == 0 else a
                r = rng.random()
                if r < 0.25:
                    other[k] = rng.getrandbits(1) << 7  # inf x 0
                elif r < 0.35:
                    other[k] = rng.choice(NAN8[fb if side == 0 else fa])
        c = rng.choice((INF32, INF32 | 1 << 31, QNAN32, SNAN32, rand_acc(rng, 0)))
    elif kind == "overflow":
        a = [rand_fp8(fa, rng, p_special=0) | (MAXFIN8[fa] if rng.random() < 0.5 else 0)
             for _ in range(4)]
        b = [rand_fp8(fb, rng, p_special=0) | (MAXFIN8[fb] if rng.random() < 0.5 else 0)
             for _ in range(4)]
        a = [x if is_finite8(x, fa) else MAXFIN8[fa] | (x & 0x80) for x in a]
        b = [x if is_finite8(x, fb) else MAXFIN8[fb] | (x & 0x80) for x in b]
        c = rng.choice((FLT_MAX, FLT_MAX - rng.randrange(4))) | rng.getrandbits(1) << 31
    elif kind == "tiny":
        a = [rng.getrandbits(1) << 7 | rng.choice((0, 1, 2)) for _ in range(4)]
        b = [rng.getrandbits(1) << 7 | rng.choice((0, 1, 2)) for _ in range(4)]
        c = rng.getrandbits(1) << 31 | rng.choice(
            (rng.randrange(1, 1 << 23), (1 << 23) | rng.getrandbits(23),
             (rng.randint(127 - 36, 127 - 30) << 23) | rng.getrandbits(23)))
    elif kind != "random":
        raise ValueError(kind)
    return word8(a), word8(b), c


KINDS = ("random", "special", "cancel", "zero", "inf", "overflow", "tiny")


def fdot4_rm(rng, rm):
    """(RM field, frames before the command) of a static mode or RM_DYNAMIC."""
    if rm == RM_DYNAMIC:
        return C.RM_DYN, [E.setrm(rng.randrange(5))]
    return rm, []


class OgvFdot4Sweep:
    """Collects the frames of FDOT4 cases: the sources loaded at SEW 8 (the
    FP8 data), the accumulator at SEW 32, SETVL at SEW 32, FDOT4, the
    destination group stored at SEW 32 (every element, so the tail is
    compared too). Memory areas are allocated upwards from area."""

    def __init__(self, test, salt, area=0x8000):
        self.t = test
        self.g = test.g
        self.rng = test.cfg.rng(salt)
        self.area = area
        self.frames = []
        self.count = 0

    def alloc(self, nbytes, align=64):
        a = self.area
        self.area += (nbytes + align - 1) // align * align
        if self.area > self.t.cfg.check_base:
            raise ValueError("FDOT4 sweep memory areas overlap the check area")
        return a

    def vlmax(self, lmul):
        return lmul * self.g.vlen // 32

    def case(self, fa, fb, rm, form, lmul=1, vl=None, kinds=KINDS, regs=(0, 8, 16),
             elems=None):
        """One FDOT4 over a whole group of fresh operands (elements of the
        kinds drawn at random, or elems: a list of (a word, b word, c)),
        VL = vl (default VLMAX), its group stored afterwards."""
        rng = self.rng
        vd, va, vb = regs
        n = self.vlmax(lmul)
        vl = n if vl is None else vl
        if elems is None:
            elems = [dot_elem(fa, fb, rng, rng.choice(kinds)) for _ in range(n)]
        elems = list(elems) + [dot_elem(fa, fb, rng, "random")
                               for _ in range(n - len(elems))]
        aw, bw, cw = ([e[k] for e in elems] for k in range(3))
        scalar = None
        if form == "vs":
            scalar = aw[rng.randrange(n)] | rng.getrandbits(32) << 32
        src = self.alloc(3 * 4 * n)
        self.t.set_memory(src, pack(aw, 32) + pack(bw, 32) + pack(cw, 32))
        rmf, pre = fdot4_rm(rng, rm)
        self.frames += [E.setvl_any(4 * n, 8, lmul),
                        E.seg_load(va, src, sew=8), E.seg_load(vb, src + 4 * n, sew=8),
                        E.setvl(n, 32, lmul), E.load(vd, src + 8 * n, sew=32)]
        self.frames += pre
        self.frames += [E.setvl(vl, 32, lmul),
                        E.fdot4(vd, va, vb, fa, fb, rm=rmf, scalar=scalar,
                                htag=0x4000 + (self.count & 0xFFF)),
                        E.setvl(n, 32, lmul)]
        dst = self.alloc(4 * n)
        self.frames.append(E.store(vd, dst, sew=32))
        self.count += 1
        return dst

    def vl_walk(self, lmul, vls=None, regs=(0, 8, 16)):
        """FDOT4 at every VL in vls (default 0 .. VLMAX) at one LMUL: the
        sources are loaded once at SEW 8; before each case the accumulator
        group is reloaded from one area (so the tail's old values are known),
        and after it the whole group is stored to an area of its own. Format
        pair, rounding mode (static or dynamic) and form are drawn per case."""
        rng = self.rng
        vd, va, vb = regs
        n = self.vlmax(lmul)
        kinds = ("random", "random", "special", "cancel", "zero", "inf", "tiny")
        elems = [dot_elem(E5M2, E5M2, rng, rng.choice(kinds)) for _ in range(n)]
        aw, bw, cw = ([e[k] for e in elems] for k in range(3))
        src = self.alloc(3 * 4 * n)
        self.t.set_memory(src, pack(aw, 32) + pack(bw, 32) + pack(cw, 32))
        self.frames += [E.setvl_any(4 * n, 8, lmul), E.seg_load(va, src, sew=8),
                        E.seg_load(vb, src + 4 * n, sew=8)]
        for vl in range(n + 1) if vls is None else vls:
            fa, fb = rng.choice(FORMAT_PAIRS)
            rmf, pre = fdot4_rm(rng, rng.choice((0, 1, 2, 3, 4, RM_DYNAMIC)))
            scalar = None
            if rng.random() < 0.3:
                scalar = rng.getrandbits(64)
            self.frames += [E.setvl(n, 32, lmul), E.load(vd, src + 8 * n, sew=32)] + pre
            self.frames += [E.setvl(vl, 32, lmul),
                            E.fdot4(vd, va, vb, fa, fb, rm=rmf, scalar=scalar,
                                    htag=0x4000 + (self.count & 0xFFF)),
                            E.setvl(n, 32, lmul), E.store(vd, self.alloc(4 * n), sew=32)]
            self.count += 1
