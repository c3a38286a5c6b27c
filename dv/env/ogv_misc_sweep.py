"""MISC-class sweep: builds the command frames that exercise the misc and
convert pipe. Short operations (MIN, MAX, SGNJ, SGNJN, SGNJX, FEQ, FLT, FLE,
CLASS, MVVF, MVVV, MVFS) over formats, vector-vector and vector-scalar forms,
VL and LMUL choices, on operands where both elements of a pair are drawn
from one pool of special values (NaN payloads and signs, signed zeros,
infinities, subnormals) so that equal, unordered and signed-zero pairs are
frequent. Conversions (CVT) of every source and destination type pair, every
rounding mode, on the directed elements of ogv_cvt_values and random ones,
with the largest legal LMUL of the pair or a chosen one. Each destination
group is stored to its own memory area; responses (flags, MVFS results) and
memory are checked by the scoreboard against the reference model."""

from model import consts as C
from model import cvt_arith as V
from model import encode as E

from . import ogv_cvt_values as CV
from .ogv_fma_sweep import RM_DYNAMIC, OgvFmaSweep
from .ogv_stim import pack, rand_fp, specials

SHORT_FUNCTS = (C.MIN, C.MAX, C.SGNJ, C.SGNJN, C.SGNJX, C.FEQ, C.FLT, C.FLE, C.CLASS,
                C.MVVF, C.MVVV, C.MVFS)
SCALAR_FORM = {C.MIN, C.MAX, C.SGNJ, C.SGNJN, C.SGNJX, C.FEQ, C.FLT, C.FLE}
FMT_TYPE = {C.FP64: C.T_FP64, C.FP32: C.T_FP32, C.FP16: C.T_FP16, C.BF16: C.T_BF16}
FMT_OF_WIDTH = {64: C.FP64, 32: C.FP32, 16: C.FP16}
SCRATCH = (0x1000, 0x7000)  # randomly filled at the start of the test, never stored to


class OgvMiscSweep(OgvFmaSweep):
    """Frames of MISC-class sweeps; keeps the SETVL state like the FMA sweep."""

    def load_values(self, reg, vals, width, lmul):
        addr = self.alloc(max(1, len(vals)) * width // 8)
        self.t.set_memory(addr, pack(vals, width))
        self.setvl(len(vals), width, lmul)
        self.frames.append(E.load(reg, addr, sew=width))
        return addr

    def load_scratch(self, reg, width, regs):
        """Load a whole group from the randomly filled scratch area below the
        sweep's memory areas (random old destination contents, no memory
        area used up)."""
        nbytes = regs * self.g.vreg_bytes
        addr = self.rng.randrange(SCRATCH[0], SCRATCH[1] - nbytes, width // 8)
        self.setvl(regs * self.g.vlen // width, width, regs)
        self.frames.append(E.load(reg, addr, sew=width))

    def pooled(self, fmt, n):
        """n elements: a third from a small pool (specials and a few numbers, so
        that pairs repeat and compare equal), the rest random with specials."""
        pool = specials(fmt) + [rand_fp(fmt, self.rng) for _ in range(4)]
        return [self.rng.choice(pool) if self.rng.random() < 0.35 else
                rand_fp(fmt, self.rng, p_special=0.25, p_sub=0.2) for _ in range(n)]

    def rm_field(self, rm):
        if rm == RM_DYNAMIC:
            self.frames.append(E.setrm(self.rng.randrange(5)))
            return C.RM_DYN
        return rm

    # ------------------------------------------------------------ short ops
    def short(self, funct, fmt, lmul=1, vl=None, form="vv", rm=C.RNE, va=8, vb=16, vd=0):
        """One short operation on fresh operands and destination, then the
        store of the destination group (MVFS: no store; its result is in the
        response)."""
        sew = C.FMT_WIDTH[fmt]
        vlmax = lmul * self.g.vlen // sew
        vl = vlmax if vl is None else vl
        self.load_values(va, self.pooled(fmt, vlmax), sew, lmul)
        self.load_values(vb, self.pooled(fmt, vlmax), sew, lmul)
        if funct != C.MVFS:
            self.load_scratch(vd, sew, lmul)
        scalar = None
        if funct == C.MVVF or (form == "vs" and funct in SCALAR_FORM):
            scalar = self.rng.choice(specials(fmt) + [rand_fp(fmt, self.rng)])
            if sew < 64:  # bits above SEW are ignored
                scalar |= self.rng.getrandbits(64 - sew) << sew
        self.setvl(vl, sew, lmul)
        self.frames.append(E.misc(funct, vd, va, vb, fmt=fmt, rm=self.rm_field(rm),
                                  scalar=scalar))
        if funct != C.MVFS:
            self.store_group(vd, sew, lmul)

    def short_sweep(self, fmt, functs=SHORT_FUNCTS, forms=("vv", "vs"), lmul=1,
                    vl_mode="max"):
        sew = C.FMT_WIDTH[fmt]
        vlmax = lmul * self.g.vlen // sew
        for funct in functs:
            for form in forms:
                if form == "vs" and funct not in SCALAR_FORM:
                    continue
                if vl_mode == "max":
                    vl = vlmax
                elif vl_mode == "partial":
                    vl = self.rng.randint(1, vlmax - 1) if vlmax > 1 else 1
                else:
                    vl = self.rng.randint(0, vlmax)
                self.short(funct, fmt, lmul, vl, form, rm=self.rng.choice((0, 1, 2, 3, 4)))
        return self.frames

    # ------------------------------------------------------------ converts
    @staticmethod
    def max_lmul(stype, dtype):
        """Largest LMUL whose destination group has at most 8 registers."""
        sw, dw = C.TYPE_WIDTH[stype], C.TYPE_WIDTH[dtype]
        return max(m for m in (1, 2, 4, 8) if max(1, m * dw // sw) <= 8)

    def cvt(self, stype, dtype, vals, rms, lmul=None, vl=None, vs2=16, vd=0):
        """CVT of the source elements vals (in chunks of VLMAX) in each mode of
        rms; the source chunk is loaded once, the destination group gets fresh
        random contents before each convert and is stored after it. vl=None
        converts whole chunks, else the first vl elements of each chunk."""
        sw, dw = C.TYPE_WIDTH[stype], C.TYPE_WIDTH[dtype]
        lmul = lmul or self.max_lmul(stype, dtype)
        dregs = max(1, lmul * dw // sw)
        vlmax = lmul * self.g.vlen // sw
        for k in range(0, len(vals), vlmax):
            chunk = vals[k:k + vlmax]
            chunk += [CV.random_source(stype, self.rng) for _ in range(vlmax - len(chunk))]
            self.load_values(vs2, chunk, sw, lmul)
            for rm in rms:
                # destination filled with random bits at the destination width
                self.load_scratch(vd, dw, dregs)
                n = vlmax if vl is None else min(vl, vlmax)
                self.setvl(n, sw, lmul)
                self.frames.append(E.misc(C.CVT, vd, 0, vs2, fmt=0, rm=self.rm_field(rm),
                                          dtype=dtype, stype=stype))
                self.store_group_width(vd, dw, dregs)
        return self.frames

    def store_group_width(self, reg, width, regs):
        """Store a whole group of regs registers at element width width."""
        vlmax = regs * self.g.vlen // width
        addr = self.alloc(vlmax * width // 8)
        self.setvl(vlmax, width, regs)
        self.frames.append(E.store(reg, addr, sew=width))
        return addr

    def cvt_pair(self, stype, dtype, rms, n_random, lmul=None, vl=None):
        vals = CV.directed(stype, dtype)
        vals = vals + [CV.random_source(stype, self.rng) for _ in range(n_random)]
        self.rng.shuffle(vals)
        return self.cvt(stype, dtype, vals, rms, lmul=lmul, vl=vl)


def cvt_pairs(fp_dst=None):
    """Every CVT pair (stype, dtype); fp_dst True: FP to FP only, False: the
    pairs with an integer side."""
    out = []
    for s in range(8):
        for d in range(8):
            if not V.is_conversion(s, d):
                continue
            both_fp = V.is_fp(s) and V.is_fp(d)
            if fp_dst is None or fp_dst == both_fp:
                out.append((s, d))
    return out
