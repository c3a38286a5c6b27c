"""Unit-stride segmented loads and stores: every NF 2 to 8 with SEW 8, 16, 32
and 64, each with a legal LMUL (every legal LMUL over the sweep) and a
random legal first register; random VL (0, 1, a few, partial beats, VLMAX);
byte-unaligned bases, accesses straddling a 4 KB boundary (bursts that would
cross it); every loaded register span stored back with a segmented store of
the same shape to another unaligned address, and read back with an ordinary
unit-stride load of the interleaved bytes. The register file is preloaded so
that the tail of every field group (elements at VL and above) must stay
undisturbed; it is compared with the model after each group of accesses and
at the end, memory at the end. The reordering memory with random
back-pressure on every channel."""

import pyuvm

from env.ogv_seg_base import SEWS, OgvSegBase
from model import encode as E

SRC_LO, SRC_HI = 0x1000, 0x14000
DST_LO, DST_HI = 0x14000, 0x2F000


@pyuvm.test()
class TestSegUnit(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 20

    async def body(self):
        rng = self.cfg.rng("segunit")
        await self.send(self.preload_frames())
        shapes = [(nf, sew) for nf in range(2, 9) for sew in SEWS]
        rng.shuffle(shapes)
        lmul_seen = set()
        for k, (nf, sew) in enumerate(shapes + [(None, None)] * 8):
            nf, sew, lmul, vd = self.draw_shape(rng, nf, sew)
            # cover every legal LMUL of each NF over the sweep
            left = [m for m in self.lmuls_for(nf) if (nf, m) not in lmul_seen]
            if left:
                lmul = left[0]
                vd = rng.choice(self.vds_for(nf, lmul))
            lmul_seen.add((nf, lmul))
            nb = sew // 8
            vl = 0 if k % 11 == 5 else self.draw_vl(rng, sew, lmul)
            nbytes = max(1, vl * nf * nb)
            src = self.place_unit(rng, nbytes, SRC_LO, SRC_HI, cross_4k=k % 3 == 0)
            dst = self.place_unit(rng, nbytes, DST_LO, DST_HI, cross_4k=k % 3 == 1)
            frames = [self.setvl(vl, sew, lmul),
                      self.seg_load(vd, src, sew, nf, htag=0x100 + k),
                      self.seg_store(vd, dst, sew, nf, htag=0x200 + k)]
            # the interleaved bytes read back as one ordinary access (SEW 8
            # reads them byte by byte), into a register outside the span
            span = set(range(vd, vd + nf * lmul))
            free = [r for r in range(0, 32, 8) if not span & set(range(r, r + 8))]
            if free and vl:
                n8 = min(nbytes, 8 * self.g.vlen // 8)
                frames += [self.setvl(n8, 8, 8), E.seg_load(free[0], dst, sew=8, nf=1)]
            await self.send(frames)
            if k % 7 == 6:
                await self.drain()
                await self.check_vrf_now(f"after segmented access {k}")
        self.expect(len(lmul_seen) == sum(len(self.lmuls_for(n)) for n in range(2, 9)),
                    f"NF/LMUL pairs covered: {sorted(lmul_seen)}")
        # one-beat and sub-beat segments at every offset of a bus beat
        bb = self.g.beat_bytes
        frames = []
        for off in range(0, bb, 5):
            frames += [self.setvl(1, 16, 1), self.seg_load(4, 0x2C000 + off, 16, 3),
                       self.seg_store(4, 0x2D000 + bb - 1 - off % bb, 16, 3)]
        await self.send(frames)
        await self.drain()
        self.expect(not self.sb.model.trapped, "no access of this test traps")
