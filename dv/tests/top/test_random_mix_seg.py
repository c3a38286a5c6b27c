"""Random command mix (dv/env/ogv_mix_base.py) with its segmented switch on:
besides the loads, stores, gathers, scatters, FMAs, DIV, MISC and
configuration commands of the other mixes, SETVL draws SEW 8 one time in
five, and half of the loads and stores are segmented (NF 1 to 8, unit
stride or strided with positive, negative and zero strides; one in twenty
with an illegal register range) or fault-only-first (a third of the
unit-stride ones), at every SEW; at SEW 8 the arithmetic and indexed draws
become such accesses. The index tables hold misaligned offsets and offsets
into bus beats that answer SLVERR or DECERR, so fault-only-first loads of the
operand pool (24 more failing beats here) trim or trap and segmented loads
trap; SETTRAP enables OF, NV,
DZ or all three at random. The register file is compared with the model
after every trap; random back-pressure throughout, the reordering memory.
The other mixes keep their command streams (the switch is off there)."""

import copy
from collections import Counter

import pyuvm

from env.ogv_mix_base import OgvMixBase
from model import consts as C


@pyuvm.test()
class TestRandomMixSeg(OgvMixBase):
    TRAP_ENABLES = (0, C.OF, C.NV, C.DZ, C.OF | C.NV | C.DZ)
    IDX_FAULTS = True
    SEG_MIX = True

    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    def index_tables(self, rng):
        """The other mixes' tables, and 24 more read-error beats in the
        operand pool (a generator of their own), so that fault-only-first
        loads trim often."""
        super().index_tables(rng)
        er = self.cfg.rng("segerr")
        bb = self.g.beat_bytes
        self.seg_err_beats = []
        for k in range(24):
            a = er.randrange(0x3000, 0x8000)
            self.set_read_error(a - a % bb, C.RESP_SLVERR if k % 2 else C.RESP_DECERR)
            self.seg_err_beats.append(a - a % bb)
        self.seg_rng = er

    def seg_mix_frame(self, rng, sew, lmul, n, supp, store):
        """As the mix base draws it; three in five fault-only-first loads then
        start a little below one of the failing beats, so that they trim (or
        trap, when element 0 is in that beat)."""
        f = super().seg_mix_frame(rng, sew, lmul, n, supp, store)
        if f[0] >> 43 & 1 and self.seg_rng.random() < 0.6:
            beat = self.seg_rng.choice(self.seg_err_beats)
            f = [f[0], beat - self.seg_rng.randrange(1, 96)]
        return f

    def mix_chunks(self):
        """The mix, and a count of what the model makes of it (logged; the
        mix must hold segmented accesses, fault-only-first trims and traps)."""
        chunks = super().mix_chunks()
        shadow = copy.deepcopy(self.sb.model)
        n = Counter()
        for frames, _ in chunks:
            for f in frames:
                kind = shadow.execute(f).kind
                n["segmented"] += "NF=" in kind and "NF=1 " not in kind + " "
                n["fault-only-first"] += "FOF" in kind
                n["trimmed"] += "trimmed" in kind
        self.logger.info(f"segmented mix: {dict(n)}")
        ok = n["segmented"] >= 10 and n["fault-only-first"] >= 4 and n["trimmed"] >= 1
        self.check(ok, f"expectation: the mix holds too few new accesses: {dict(n)}")
        return chunks
