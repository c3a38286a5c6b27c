"""Base of the top-level tests of the AXI4 write channel against a
subordinate that orders its AW and W handshakes (AMBA AXI4, Dependencies
between channel handshake signals: the manager must not wait for AWREADY or
WREADY before it asserts AWVALID or WVALID; the subordinate may wait for
WVALID before it asserts AWREADY, and for the AW before WREADY). A test sets
`wr_dep` (the memory's dependency mode, see OgvAxiRamWrite); the traffic is
the same in both:

- write bursts of every length 1 to 8 beats: unit-stride stores at SEW 64
  from the start of an 8-beat block, one burst each, then at byte-unaligned
  bases (a burst more, or a shorter last one);
- random unit-stride stores (SEW 16/32/64, LMUL 1..8, full, partial and
  single-element VL, byte-unaligned bases, none crossing 4 KB), sent back to
  back with no other command between them, some to overlapping ranges;
- strided stores (positive, negative and zero strides: single-beat bursts),
  indexed stores (scatters, index group loaded just before), segmented
  stores (NF 2 to 4, unit stride and strided) and SEW 8 stores;
- a FENCE after each group, then unit-stride loads that read the stored
  ranges back into registers (the register file is compared with the model
  after each group and at the end);
- a store whose B answers SLVERR after it committed (its B also held
  behind a younger store's B), so a BUS_ERROR response follows its OK.

Responses, memory and register file come from the reference model through
the scoreboard. The hang watchdog is short (3,000 cycles without a
handshake), so a manager that waits for a handshake the subordinate never
gives fails within a few thousand cycles. The test also checks that every
burst length 1 to 8 was written and, in the first mode, that some bursts had
W beats accepted before their AW (the memory placed them by AW order)."""

from model import consts as C
from model import encode as E

from .ogv_seg_base import OgvSegBase
from .ogv_stim import random_indexes

PAGE = 0x1000
ALIGNED = 0x04000   # one 8-beat-block-aligned store per burst length (4 KB)
UNIT_LO, UNIT_HI = 0x08000, 0x10000
STRIDED_LO, STRIDED_HI = 0x10000, 0x18000
SCATTER = 0x18000   # scatter base; indexes below 0x2000
INDEX_TAB = 0x1C000
SEG_LO, SEG_HI = 0x20000, 0x28000
SEW8_LO, SEW8_HI = 0x28000, 0x2C000
ERR_BASE = 0x2C000


class OgvWrDepBase(OgvSegBase):
    wr_dep = "none"

    def configure(self, cfg):
        super().configure(cfg)
        cfg.wr_dep = self.wr_dep
        cfg.watchdog_cycles = 3000
        cfg.rd_latency = 6
        cfg.rd_jitter = 8

    # ---------------------------------------------------------------- helpers
    def lmul_for(self, sew, vl):
        return next(m for m in (1, 2, 4, 8) if self.vlmax(sew, m) >= vl)

    def in_page(self, rng, nbytes, lo, hi, align=1):
        """A base in [lo, hi) whose nbytes do not cross a 4 KB boundary."""
        page = rng.randrange(lo // PAGE, hi // PAGE) * PAGE
        off = rng.randrange(0, PAGE - nbytes + 1)
        return page + off - off % align

    def readback(self, stores):
        """Frames loading the stored ranges (base, sew, vl) back, unit stride
        into v24..v31 (LMUL 8 at most: 8 registers)."""
        frames = []
        for base, nbytes in stores:
            n = min(nbytes, 8 * self.g.vreg_bytes)
            frames += [self.setvl(n, 8, 8), E.seg_load(24, base, sew=8)]
        return frames

    async def group(self, label, frames, stores):
        """Send frames, a FENCE, the read-back loads; drain; compare the
        register file with the model."""
        await self.send(frames + [E.fence()] + self.readback(stores))
        await self.drain()
        await self.check_vrf_now(f"after {label}")

    # ---------------------------------------------------------------- traffic
    async def body(self):
        rng = self.cfg.rng("wrdep")
        g = self.g
        bb = g.beat_bytes
        blk = 8 * bb
        await self.send(self.preload_frames())

        # one burst of each length 1..8 from an 8-beat block, then the same
        # lengths from a byte-unaligned base (crossing into a second burst or not)
        frames, stores = [], []
        for n in range(1, 9):
            vl = n * bb // 8
            base = ALIGNED + 2 * blk * (n - 1)
            lmul = self.lmul_for(64, vl)
            frames += [self.setvl(vl, 64, lmul),
                       E.store(rng.randrange(0, 32, lmul), base, sew=64, htag=0x100 + n)]
            stores.append((base, n * bb))
        for n in range(1, 9):
            sew = rng.choice((16, 32, 64))
            nbytes = n * bb - rng.randrange(0, bb // 2)
            vl = max(1, nbytes // (sew // 8))
            base = ALIGNED + 0x800 + 2 * blk * (n - 1) + rng.randrange(1, bb)
            lmul = self.lmul_for(sew, vl)
            frames += [self.setvl(vl, sew, lmul),
                       E.store(rng.randrange(0, 32, lmul), base, sew=sew, htag=0x110 + n)]
            stores.append((base, vl * sew // 8))
        await self.group("bursts of 1 to 8 beats", frames, stores)

        # random unit-stride stores back to back (one SETVL per run of stores)
        frames, stores = [], []
        for run in range(5):
            sew = rng.choice((16, 32, 64))
            lmul = rng.choice((1, 2, 4, 8))
            vlmax = self.vlmax(sew, lmul)
            vl = rng.choice((vlmax, vlmax, rng.randint(1, vlmax), 1))
            nbytes = vl * sew // 8
            frames.append(self.setvl(vl, sew, lmul))
            prev = None
            for k in range(5):
                if prev is not None and k % 3 == 2:   # overlapping an older store
                    base = min(prev + rng.randrange(-bb, bb), UNIT_HI - nbytes)
                    base -= max(0, (base % PAGE) + nbytes - PAGE)
                else:
                    base = self.in_page(rng, nbytes, UNIT_LO, UNIT_HI)
                prev = base
                frames.append(E.store(rng.randrange(0, 32, lmul), base, sew=sew))
                stores.append((base, nbytes))
        await self.group("back-to-back unit-stride stores", frames, stores[-8:])

        # strided stores: single-beat bursts, back to back
        frames, stores = [], []
        for k in range(8):
            sew = rng.choice((16, 32, 64))
            nb = sew // 8
            lmul = rng.choice((1, 2))
            vl = min(12, self.vlmax(sew, lmul), rng.choice((12, rng.randint(1, 12))))
            stride = rng.choice((nb, 3 * nb, -2 * nb, 0, 0x40 + nb))
            while (vl - 1) * abs(stride) + nb > PAGE:
                vl = (vl + 1) // 2
            span = (vl - 1) * abs(stride) + nb
            base = self.in_page(rng, span, STRIDED_LO, STRIDED_HI, nb)
            if stride < 0:
                base += (vl - 1) * -stride
            frames += [self.setvl(vl, sew, lmul),
                       E.store(rng.randrange(0, 32, lmul), base, sew=sew, funct=C.LS_STRIDED,
                               stride=stride)]
            stores.append((base - (vl - 1) * -stride if stride < 0 else base, span))
        await self.group("strided stores", frames, stores)

        # indexed stores (scatters), the index group loaded just before
        frames, stores = [], []
        for k in range(4):
            sew = rng.choice((16, 32, 64))
            nb = sew // 8
            lmul = rng.choice((1, 2, 4))
            vl = min(16, self.vlmax(sew, lmul), rng.choice((16, rng.randint(1, 16))))
            idx = random_indexes(rng, vl, nb, 0x2000)
            tab = INDEX_TAB + 0x400 * k
            self.set_memory(tab, b"".join(v.to_bytes(nb, "little") for v in idx))
            vs2, vd = rng.sample(list(range(0, 24, lmul)), 2)
            frames += [self.setvl(vl, sew, lmul), E.load(vs2, tab, sew=sew),
                       E.store(vd, SCATTER, sew=sew, funct=C.LS_INDEXED, vs2=vs2)]
        stores = [(SCATTER + 0x800 * k, 0x800) for k in range(4)]
        await self.group("indexed stores", frames, stores)

        # segmented stores (unit stride and strided) and SEW 8 stores
        frames, stores = [], []
        for k in range(6):
            nf = rng.randint(2, 4)
            sew = rng.choice((16, 32))
            nb = sew // 8
            lmul = rng.choice(self.lmuls_for(nf))
            vd = rng.choice(self.vds_for(nf, lmul))
            vl = self.draw_vl(rng, sew, lmul)
            seg = nf * nb
            frames.append(self.setvl(vl, sew, lmul))
            if k % 2 == 0:
                base = self.in_page(rng, vl * seg, SEG_LO, SEG_HI)
                frames.append(self.seg_store(vd, base, sew, nf))
                stores.append((base, vl * seg))
            else:
                vl = min(vl, 8)
                frames[-1] = self.setvl(vl, sew, lmul)
                stride = seg + nb * rng.randint(0, 3)
                span = (vl - 1) * stride + seg
                base = self.in_page(rng, span, SEG_LO, SEG_HI, nb)
                frames.append(self.seg_store(vd, base, sew, nf, stride=stride))
                stores.append((base, span))
        for k in range(6):
            lmul = rng.choice((1, 2, 4, 8))
            vl = rng.choice((self.vlmax(8, lmul), rng.randint(1, self.vlmax(8, lmul))))
            frames.append(self.setvl(vl, 8, lmul))
            if k % 3 == 2:
                vl = min(vl, 24)
                frames[-1] = self.setvl(vl, 8, lmul)
                stride = rng.choice((1, 3, -1, 0))
                span = (vl - 1) * abs(stride) + 1
                base = self.in_page(rng, span, SEW8_LO, SEW8_HI)
                if stride < 0:
                    base += vl - 1
                frames.append(E.seg_store(rng.randrange(0, 32, lmul), base, sew=8,
                                          funct=C.LS_STRIDED, stride=stride))
            else:
                base = self.in_page(rng, vl, SEW8_LO, SEW8_HI)
                frames.append(E.seg_store(rng.randrange(0, 32, lmul), base, sew=8))
                stores.append((base, vl))
        await self.group("segmented and SEW 8 stores", frames, stores)

        # a write-response error after commit: SLVERR on the second beat of a
        # 4-beat store, its B held behind a younger store's B; younger stores
        # back to back behind it, a FENCE, then a read-back
        wr = self.env.mem.wr
        err = ERR_BASE + 3
        self.set_write_error(err - err % bb + bb, C.RESP_SLVERR)
        if wr.order == "reorder":
            wr.hold_next_b(addr=err - err % bb, limit=400)
        vl = 4 * bb // 8
        frames = [self.setvl(vl, 64, self.lmul_for(64, vl)),
                  E.store(4, err, sew=64, htag=0x2E0)]
        for k in range(3):
            frames.append(E.store(6 + 2 * k, ERR_BASE + 0x400 * (k + 1), sew=64))
        await self.group("a store answered SLVERR on B", frames,
                         [(ERR_BASE + 0x400 * (k + 1), vl * 8) for k in range(3)])
        self.check(self.sb.matched_async >= 1, "no BUS_ERROR response was matched")

        # the traffic met the subordinate's rules as intended
        lens = sorted(wr.burst_beats)
        self.check(all(n in wr.burst_beats for n in range(1, 9)),
                   f"write bursts of every length 1 to 8 not all seen: lengths {lens}")
        if self.wr_dep == "aw_after_w":
            self.check(wr.w_early > 0, "no burst had a W beat accepted before its AW")
        self.logger.info(f"write bursts by beats: {dict(sorted(wr.burst_beats.items()))}; "
                         f"{self.env.mem.order_summary()}")
