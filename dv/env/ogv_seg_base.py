"""Base of the top-level tests of segmented and fault-only-first accesses:
shape draws (NF, SEW, LMUL, register range within the programming model's
limits), frames that preload the whole register file (so that elements a
load must leave alone are visible), placement of accesses in the test's
data area, and the frames of a segmented access at any element width.

Expected responses, memory and register file come from the reference model
(dv/model/segment.py) through the scoreboard; the register file is compared
at the end of every test (the base test's dump) and where a test asks."""

import copy

from model import consts as C
from model import encode as E

from .ogv_base_test import OgvBaseTest

SEWS = (8, 16, 32, 64)
LMULS = (1, 2, 4, 8)
PRELOAD = 0x30000  # the register file is preloaded from here (8 KB)


class OgvSegBase(OgvBaseTest):
    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    # ------------------------------------------------------------------ shapes
    def vlmax(self, sew, lmul):
        return lmul * self.g.vlen // sew

    @staticmethod
    def lmuls_for(nf):
        return [m for m in LMULS if nf * m <= 8]

    @staticmethod
    def vds_for(nf, lmul):
        """Legal first registers of an NF-field access: aligned to LMUL and
        with vd + NF x LMUL <= 32."""
        return [v for v in range(0, 32, lmul) if v + nf * lmul <= 32]

    def draw_shape(self, rng, nf=None, sew=None):
        """(nf, sew, lmul, vd) of a legal segmented access."""
        nf = nf or rng.randint(2, 8)
        sew = sew or rng.choice(SEWS)
        lmul = rng.choice(self.lmuls_for(nf))
        vd = rng.choice(self.vds_for(nf, lmul))
        return nf, sew, lmul, vd

    def draw_vl(self, rng, sew, lmul):
        vlmax = self.vlmax(sew, lmul)
        return rng.choice((vlmax, vlmax, rng.randint(1, vlmax), 1, min(3, vlmax)))

    # ------------------------------------------------------------------ frames
    def preload_frames(self, base=PRELOAD, htag=0xE000):
        """Load all 32 registers from base (SEW 64, LMUL 8); leaves that
        configuration."""
        vlmax = 8 * self.g.vlen // 64
        grp = 8 * self.g.vreg_bytes
        frames = [E.setvl(vlmax, 64, 8, htag=htag)]
        for k, reg in enumerate((0, 8, 16, 24)):
            frames.append(E.load(reg, base + k * grp, sew=64, htag=htag + 1 + k))
        return frames

    @staticmethod
    def setvl(vl, sew, lmul, htag=0):
        return E.setvl_any(vl, sew, lmul, htag=htag)

    @staticmethod
    def seg_load(vd, base, sew, nf, stride=None, fof=0, htag=0, supp=0):
        funct = C.LS_UNIT if stride is None else C.LS_STRIDED
        return E.seg_load(vd, base, sew=sew, nf=nf, funct=funct, stride=stride or 0,
                          fof=fof, htag=htag, supp=supp)

    @staticmethod
    def seg_store(vd, base, sew, nf, stride=None, htag=0, supp=0):
        funct = C.LS_UNIT if stride is None else C.LS_STRIDED
        return E.seg_store(vd, base, sew=sew, nf=nf, funct=funct, stride=stride or 0,
                           htag=htag, supp=supp)

    # --------------------------------------------------------------- placement
    def place_unit(self, rng, nbytes, lo, hi, cross_4k=False):
        """A byte base of an access of nbytes in [lo, hi): anywhere, or
        straddling a 4 KB boundary."""
        if cross_4k and nbytes > 1:
            pages = [p for p in range(lo // 4096 + 1, hi // 4096)
                     if p * 4096 - nbytes + 1 >= lo and p * 4096 + nbytes <= hi]
            if pages:
                return rng.choice(pages) * 4096 - rng.randint(1, nbytes - 1)
        return rng.randrange(lo, hi - nbytes)

    @staticmethod
    def place_strided(rng, vl, stride, seg_bytes, nb, lo, hi):
        """An element-aligned base of a strided access whose segments lie in
        [lo, hi), or None."""
        span = (vl - 1) * abs(stride) + seg_bytes
        if span > hi - lo:
            return None
        first = lo + ((vl - 1) * -stride if stride < 0 else 0)
        last = hi - span + (first - lo)
        base = rng.randrange(first, last + 1)
        return base - base % nb

    def pick_stride(self, rng, seg_bytes, nb):
        kind = rng.choice(("gap", "neg", "zero", "dense", "page", "negpage", "large"))
        return {"gap": seg_bytes + nb * rng.randint(0, 5),
                "neg": -(seg_bytes + nb * rng.randint(0, 5)),
                "zero": 0,
                "dense": seg_bytes,
                "page": 0x1000 + nb * rng.randint(0, 3),
                "negpage": -(0x1000 + nb * rng.randint(1, 3)),
                "large": nb * rng.randint(300, 700)}[kind]

    # ---------------------------------------------------------------- checks
    def predict(self, frames):
        """The responses (None when suppressed) a copy of the scoreboard's
        model gives for frames sent now; the model itself is not changed."""
        shadow = copy.deepcopy(self.sb.model)
        return [shadow.execute(f).rsp for f in frames]

    def expect(self, cond, msg):
        """A check of the test's own expectation of the model (hand-derived),
        so that a model defect cannot pass unnoticed."""
        return self.check(cond, f"expectation: {msg}")
