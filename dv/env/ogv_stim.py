"""Stimulus helpers: FP operand generators (special values, subnormals, values
near each other for cancellation), element packing, frames that fill a
register group from memory, and index offsets for indexed accesses."""

from model import consts as C
from model import encode as E
from model.fpexact import GEOM

_W = {C.FP64: 64, C.FP32: 32, C.FP16: 16, C.BF16: 16}


def specials(fmt):
    """Named special encodings of a format: zeros, infinities, quiet and signaling
    NaNs, smallest and largest subnormals, smallest and largest normals, one."""
    eb, mb = GEOM[fmt]
    w = _W[fmt]
    s = 1 << (w - 1)
    einf = ((1 << eb) - 1) << mb
    one = ((1 << (eb - 1)) - 1) << mb
    v = [0, s, einf, s | einf, einf | (1 << (mb - 1)), einf | 1, s | einf | (1 << (mb - 1)) | 5,
         1, s | 1, (1 << mb) - 1, s | ((1 << mb) - 1), 1 << mb, s | (1 << mb),
         einf - 1, s | (einf - 1), one, s | one]
    return v


def rand_fp(fmt, rng, p_special=0.15, p_sub=0.15):
    eb, mb = GEOM[fmt]
    w = _W[fmt]
    r = rng.random()
    sign = rng.getrandbits(1) << (w - 1)
    if r < p_special:
        return rng.choice(specials(fmt))
    if r < p_special + p_sub:
        return sign | rng.randrange(1, 1 << mb)
    if r < 0.6:  # moderate exponents around one, so sums cancel and round
        bias = (1 << (eb - 1)) - 1
        e = bias + rng.randint(-6, 6)
        return sign | (e << mb) | rng.getrandbits(mb)
    if r < 0.7:  # near the overflow and underflow thresholds
        e = rng.choice([1, 2, (1 << eb) - 2, (1 << eb) - 3])
        return sign | (e << mb) | rng.getrandbits(mb)
    return sign | (rng.randrange(1, (1 << eb) - 1) << mb) | rng.getrandbits(mb)


def pack(elems, width):
    nb = width // 8
    return b"".join((e & ((1 << width) - 1)).to_bytes(nb, "little") for e in elems)


def rand_elems(fmt, n, rng, **kw):
    return [rand_fp(fmt, rng, **kw) for _ in range(n)]


def fill_group_frames(reg, addr, sew, lmul, vlen):
    """Load a whole group (VL = VLMAX) from addr; leaves VL = VLMAX at sew/lmul."""
    vlmax = lmul * vlen // sew
    return [E.setvl(vlmax, sew, lmul), E.load(reg, addr, sew=sew)]


def rm_field(rm):
    """RM field value and the SETRM frames needed: a static mode or dynamic (-1..)."""
    return rm


def random_indexes(rng, vl, nb, top, crowd=False):
    """vl byte offsets of nb-byte elements, aligned to nb and below top - nb:
    duplicates, descending runs, neighbours of a 4 KB boundary and random
    offsets. With crowd, a quarter of the calls put every element on one of
    three offsets (a later element to the same address must win)."""
    out = []
    if crowd:
        few = [rng.randrange(0, top // nb - 1) * nb for _ in range(3)]
        crowd = rng.random() < 0.25
    for _ in range(vl):
        r = rng.random()
        if crowd:
            out.append(rng.choice(few))
        elif out and r < 0.15:
            out.append(rng.choice(out))
        elif out and r < 0.35:
            out.append(max(0, out[-1] - nb * rng.randint(1, 4)))
        elif r < 0.5:
            page = rng.randrange(1, top // 4096)
            out.append(page * 4096 - nb * rng.randint(-1, 2))
        else:
            out.append(rng.randrange(0, top // nb - 1) * nb)
    return [min(x, top - 2 * nb) // nb * nb for x in out]
