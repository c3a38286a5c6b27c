"""Strided segmented loads and stores: NF 2 to 8, SEW 8 to 64, strides larger
than the segment (gaps), equal to it (packed), negative, zero (a load reads
one segment into every element; a store leaves the last segment), one page
and more (one segment per 4 KB page), negative pages, and segments that
straddle a 4 KB boundary; strided stores read back by unit-stride loads and
mixed with unit-stride segmented accesses of overlapping ranges (memory
ordering). Misaligned segments (base or stride not a multiple of SEW/8) trap
with cause MISALIGNED at the lowest misaligned segment; the store writes
nothing and the younger commands are FLUSHED until CLRTRAP. Registers
(preloaded: tails undisturbed) and memory against the model."""

import pyuvm

from env.ogv_seg_base import SEWS, OgvSegBase
from model import consts as C
from model import encode as E

LO, HI = 0x1000, 0x2F000


@pyuvm.test()
class TestSegStrided(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 20

    async def body(self):
        rng = self.cfg.rng("segstrided")
        await self.send(self.preload_frames())
        shapes = [(nf, sew) for nf in range(2, 9) for sew in SEWS]
        rng.shuffle(shapes)
        n = 0
        frames = []
        kinds = set()
        for nf, sew in shapes:
            for _ in range(20):
                nf, sew, lmul, vd = self.draw_shape(rng, nf, sew)
                nb = sew // 8
                seg = nf * nb
                vl = self.draw_vl(rng, sew, lmul)
                vl = min(vl, 48)
                ld_stride = self.pick_stride(rng, seg, nb)
                st_stride = self.pick_stride(rng, seg, nb)
                src = self.place_strided(rng, vl, ld_stride, seg, nb, LO, HI)
                dst = self.place_strided(rng, vl, st_stride, seg, nb, LO, HI)
                if src is not None and dst is not None:
                    break
            else:
                continue
            kinds.update(k for k, hit in (("zero", 0 in (ld_stride, st_stride)),
                                          ("neg", min(ld_stride, st_stride) < 0)) if hit)
            frames += [self.setvl(vl, sew, lmul),
                       self.seg_load(vd, src, sew, nf, stride=ld_stride, htag=0x100 + n),
                       self.seg_store(vd, dst, sew, nf, stride=st_stride, htag=0x200 + n)]
            if n % 4 == 3:  # unit-stride segmented read of the stored range
                frames.append(self.seg_load(vd, dst - dst % 64, sew, nf, htag=0x300 + n))
            if n % 9 == 8:
                await self.send(frames)
                frames = []
                await self.drain()
                await self.check_vrf_now(f"after strided access {n}")
            n += 1
        # a segment that straddles a 4 KB boundary, at every element width
        for sew in SEWS:
            nb = sew // 8
            frames += [self.setvl(3, sew, 1),
                       self.seg_load(8, 0x5000 - 2 * nb, sew, 4, stride=0x1000),
                       self.seg_store(8, 0x9000 - nb, sew, 4, stride=-0x1000)]
        await self.send(frames)
        await self.drain()
        self.expect(not self.sb.model.trapped, "no aligned access traps")
        # misaligned segments: trap at the lowest misaligned segment
        cases = ((16, 1, 4, 3, True), (32, 0, 6, 2, False), (64, 4, 16, 3, True),
                 (32, 0, -10, 4, False), (16, 0, 0x1001, 2, True), (64, 0, 0x1004, 5, False))
        frames = []
        hand = {}
        for k, (sew, off, stride, nf, is_load) in enumerate(cases):
            nb = sew // 8
            base = 0x20000 + 0x2000 * k + off
            acc = self.seg_load if is_load else self.seg_store
            frames += [self.setvl(6, sew, 1),
                       acc(12, base, sew, nf, stride=stride, htag=0x7A0 + k),
                       self.seg_store(12, 0xA000 + 0x100 * k, sew, nf),  # FLUSHED
                       E.clrtrap(),
                       self.seg_store(12, 0xB000 + 0x100 * k, sew, nf, stride=3 * nb * nf)]
            hand[0x7A0 + k] = next(i for i in range(6) if (base + i * stride) % nb)
        for r in self.predict(frames):
            if r is not None and r.htag in hand:
                self.expect((r.status, r.cause, r.elem) ==
                            (C.ST_TRAP, C.C_MISALIGNED, hand[r.htag]),
                            f"misaligned case 0x{r.htag:x}: model gives {r}")
        await self.send(frames)
        await self.drain()
        self.expect(kinds == {"zero", "neg"}, f"zero and negative strides drawn: {kinds}")
