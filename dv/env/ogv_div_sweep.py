"""DIV-class sweep: builds the command frames that exercise DIV, RDIV and SQRT
over formats, rounding modes (static and dynamic), vector-vector and
vector-scalar forms (SQRT: vector only), VL and LMUL choices, with fresh
random destinations so that tail elements are visible. Operands mix special
values (zeros, infinities, quiet and signaling NaNs), subnormals, values near
one and values near the overflow and underflow thresholds; square-root
operands are mostly positive. Each result group is stored to its own memory
area; responses (flags) and memory are checked by the scoreboard against the
reference model."""

from model import consts as C
from model import encode as E

from .ogv_fma_sweep import RM_DYNAMIC, OgvFmaSweep
from .ogv_stim import pack, rand_fp

DIV_FUNCTS = (C.DIV, C.RDIV, C.SQRT)


class OgvDivSweep(OgvFmaSweep):
    """Frames of DIV-class sweeps; keeps the SETVL state like the FMA sweep."""

    def rand_operand(self, fmt, sqrt=False, **kw):
        v = rand_fp(fmt, self.rng, **kw)
        if sqrt and self.rng.random() < 0.75:  # mostly positive radicands
            v &= ~(1 << (C.FMT_WIDTH[fmt] - 1))
        return v

    def load_values(self, reg, vals, width, lmul):
        """Load vals (element bit patterns) into the group at reg (VL = len)."""
        addr = self.alloc(max(1, len(vals)) * width // 8)
        self.t.set_memory(addr, pack(vals, width))
        self.setvl(len(vals), width, lmul)
        self.frames.append(E.load(reg, addr, sew=width))
        return addr

    def load_operands(self, reg, fmt, lmul, sqrt=False, **kw):
        sew = C.FMT_WIDTH[fmt]
        n = lmul * self.g.vlen // sew
        return self.load_values(reg, [self.rand_operand(fmt, sqrt, **kw) for _ in range(n)],
                                sew, lmul)

    def one(self, funct, fmt, lmul, vl, rm, form, va=8, vb=16, vd=0, htag=0, **kw):
        """Frames of one DIV-class instruction on fresh operands and a fresh
        destination, followed by the store of the destination group."""
        sew = C.FMT_WIDTH[fmt]
        sqrt = funct == C.SQRT
        if not sqrt:
            self.load_operands(va, fmt, lmul, **kw)
        self.load_operands(vb, fmt, lmul, sqrt=sqrt, **kw)
        self.load_random(vd, fmt, sew, lmul, **kw)
        if rm == RM_DYNAMIC:
            self.frames.append(E.setrm(self.rng.randrange(5)))
            rmf = C.RM_DYN
        else:
            rmf = rm
        scalar = None
        if form == "vs":
            scalar = self.rand_operand(fmt, **kw)
            if sew < 64:  # bits above SEW are ignored
                scalar |= self.rng.getrandbits(64 - sew) << sew
        self.setvl(vl, sew, lmul)
        self.frames.append(E.div(funct, vd, va, vb, fmt=fmt, rm=rmf, scalar=scalar,
                                 htag=htag))
        self.store_group(vd, sew, lmul)

    def sweep(self, fmt, functs=DIV_FUNCTS, rms=(0, 1, 2, 3, 4, RM_DYNAMIC),
              forms=("vv", "vs"), lmul=1, vl_mode="max", **kw):
        """Frames for every (function, rounding mode, form) combination; SQRT
        takes the vector form only (VSCALAR is illegal for it)."""
        sew = C.FMT_WIDTH[fmt]
        vlmax = lmul * self.g.vlen // sew
        for funct in functs:
            for rm in rms:
                for form in forms:
                    if funct == C.SQRT and form == "vs":
                        continue
                    if vl_mode == "max":
                        vl = vlmax
                    elif vl_mode == "partial":  # a partial last beat or register
                        vl = self.rng.randint(1, vlmax - 1) if vlmax > 1 else 1
                    else:
                        vl = self.rng.randint(0, vlmax)
                    self.one(funct, fmt, lmul, vl, rm, form, **kw)
        return self.frames
