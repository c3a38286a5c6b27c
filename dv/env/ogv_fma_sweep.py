"""FMA-class sweep: builds the command frames that exercise FMA functions over
rounding modes (static and dynamic), vector-vector and vector-scalar forms,
VL and LMUL choices, with fresh random destinations so that accumulate forms
and tails are visible. Each result group is stored to its own memory area;
responses (flags) and memory are checked by the scoreboard."""

from model import consts as C
from model import encode as E

from .ogv_stim import pack, rand_fp

RM_DYNAMIC = -1


class OgvFmaSweep:
    """Collects frames while tracking the current SETVL state to avoid
    redundant configuration commands."""

    def __init__(self, test, salt, area=0x8000):
        self.t = test
        self.g = test.g
        self.rng = test.cfg.rng(salt)
        self.area = area
        self.frames = []
        self.vtype = None

    def alloc(self, nbytes, align=64):
        a = self.area
        self.area += (nbytes + align - 1) // align * align
        if self.area > self.t.cfg.dump_base:
            raise ValueError("sweep memory areas overlap the dump area")
        return a

    def setvl(self, avl, sew, lmul):
        if self.vtype != (avl, sew, lmul):
            self.frames.append(E.setvl(avl, sew, lmul))
            self.vtype = (avl, sew, lmul)

    def load_random(self, reg, fmt, width, lmul, nelem=None, **kw):
        vlmax = lmul * self.g.vlen // width
        n = vlmax if nelem is None else nelem
        vals = [rand_fp(fmt, self.rng, **kw) for _ in range(n)]
        addr = self.alloc(n * width // 8)
        self.t.set_memory(addr, pack(vals, width))
        self.setvl(n, width, lmul)
        self.frames.append(E.load(reg, addr, sew=width))
        return addr

    def store_group(self, reg, width, lmul):
        vlmax = lmul * self.g.vlen // width
        addr = self.alloc(vlmax * width // 8)
        self.setvl(vlmax, width, lmul)
        self.frames.append(E.store(reg, addr, sew=width))
        return addr

    def sweep(self, fmt, functs=range(12), rms=(0, 1, 2, 3, 4, RM_DYNAMIC),
              forms=("vv", "vs"), lmul=1, widen=False, vl_mode="max", **kw):
        """Frames for every (function, rounding mode, form) combination."""
        sew = C.FMT_WIDTH[fmt]
        dw = 32 if widen else sew
        dl = 2 * lmul if widen else lmul
        vlmax = lmul * self.g.vlen // sew
        va, vb, vd = 8, 16, 0
        self.load_random(va, fmt, sew, lmul, **kw)
        self.load_random(vb, fmt, sew, lmul, **kw)
        for funct in functs:
            for rm in rms:
                for form in forms:
                    vl = vlmax if vl_mode == "max" else self.rng.randint(0, vlmax)
                    dfmt = C.FP32 if widen else fmt
                    self.load_random(vd, dfmt, dw, dl, **kw)
                    if rm == RM_DYNAMIC:
                        self.frames.append(E.setrm(self.rng.randrange(5)))
                        rmf = C.RM_DYN
                    else:
                        rmf = rm
                    scalar = None
                    if form == "vs":
                        scalar = rand_fp(fmt, self.rng, **kw)
                        scalar |= self.rng.getrandbits(64 - sew) << sew if sew < 64 else 0
                    self.setvl(vl, sew, lmul)
                    self.frames.append(E.fma(funct, vd, va, vb, fmt=fmt, rm=rmf,
                                             scalar=scalar, widen=int(widen)))
                    self.store_group(vd, dw, dl)
        return self.frames
