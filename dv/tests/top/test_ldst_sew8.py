"""Loads and stores at SEW 8 (programming model: every load and store kind
accepts SEW 8; FMT is not checked): unit stride at every byte offset, every
LMUL, random VL (0, 1, partial, VLMAX = LMUL x VLEN / 8) and 4 KB crossings;
strided with positive, negative and zero strides (any stride: every byte
address is aligned); indexed loads and stores with 8-bit index elements
(offsets 0 to 255, duplicates: the later element wins in a scatter); a
read error (SLVERR, DECERR) and an MPU permission fault at a byte element
(ELEM the byte's element index), the destination restored and the younger
commands FLUSHED. Registers (preloaded) and memory against the model."""

import pyuvm

from env.ogv_seg_base import LMULS, OgvSegBase
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
REGIONS = [(0x00000, 0x2BFFF, RW), (0x2D000, 0x3FFFF, RW)]


@pyuvm.test()
class TestLdstSew8(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 20

    async def body(self):
        rng = self.cfg.rng("sew8")
        g = self.g
        bb = g.beat_bytes
        await self.send(self.preload_frames())
        frames = []
        for k in range(40):
            lmul = LMULS[k % 4]
            vlmax = self.vlmax(8, lmul)
            vl = rng.choice((vlmax, rng.randint(0, vlmax), 1, rng.randint(1, bb + 1)))
            vd = rng.randrange(0, 32, lmul)
            if k % 5 == 0:
                src = 0x1000 * rng.randint(1, 15) - rng.randint(1, max(1, vl))
            else:
                src = rng.randrange(0x1000, 0x12000)
            dst = rng.randrange(0x14000, 0x24000)
            frames += [self.setvl(vl, 8, lmul),
                       E.seg_load(vd, src, sew=8),
                       E.seg_store(vd, dst, sew=8)]
            if k % 3 == 0:
                stride = rng.choice((1, 3, -1, -7, 0, 0x1001, 64))
                base = rng.randrange(0x8000, 0x10000)
                frames += [E.seg_load(vd, base, sew=8, funct=C.LS_STRIDED, stride=stride),
                           E.seg_store(vd, dst + 0x20, sew=8, funct=C.LS_STRIDED,
                                       stride=-stride + 2)]
            if k % 8 == 7:
                frames.append(E.fence())
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now("after unit-stride and strided SEW 8 accesses")
        # indexed at SEW 8: an index group of 8-bit offsets loaded from a table
        frames = []
        for k, lmul in enumerate((1, 2, 4, 8, 1, 2)):
            vl = self.vlmax(8, lmul)
            idx = [rng.randrange(256) for _ in range(vl)]
            for i in range(1, vl, 7):
                idx[i] = idx[i - 1]  # duplicates
            table = 0x26000 + 0x400 * k
            self.set_memory(table, pack(idx, 8))
            ix = 16 if lmul < 8 else 8
            vd = 0 if lmul < 8 else 16
            frames += [self.setvl(vl, 8, lmul), E.seg_load(ix, table, sew=8),
                       E.load(vd, 0x5000 + 0x100 * k, sew=16, funct=C.LS_INDEXED, vs2=ix),
                       E.store(vd, 0x1C000 + 0x200 * k, sew=16, funct=C.LS_INDEXED, vs2=ix)]
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now("after SEW 8 gathers and scatters")
        # faults at a byte element
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        cases = []
        base = 0x2C000 - 13  # bytes from 0x2C000 are not permitted: element 13
        cases.append(([self.setvl(40, 8, 1), E.seg_load(4, base, sew=8, htag=0x301)],
                      0x301, C.C_LOAD_PERM, 13))
        cases.append(([self.setvl(40, 8, 1), E.seg_store(4, base + 5, sew=8, htag=0x302)],
                      0x302, C.C_STORE_PERM, 8))
        b2 = 0x9000 + 7
        beat = b2 - b2 % bb + bb
        self.set_read_error(beat, C.RESP_SLVERR)
        cases.append(([self.setvl(self.vlmax(8, 2), 8, 2), E.seg_load(2, b2, sew=8,
                                                                       htag=0x303)],
                      0x303, C.C_LOAD_SLVERR, beat - b2))
        b3 = 0xA000 + 3
        self.set_read_error(b3 - b3 % bb, C.RESP_DECERR)
        cases.append(([self.setvl(9, 8, 1), E.seg_load(6, b3, sew=8, funct=C.LS_STRIDED,
                                                       stride=-1, htag=0x304)],
                      0x304, C.C_LOAD_DECERR, 0))
        for frames, htag, cause, elem in cases:
            frames = frames + [E.seg_store(4, 0x1F000, sew=8), E.clrtrap()]
            got = [r for r in self.predict(frames) if r is not None and r.htag == htag]
            self.expect(got and (got[0].status, got[0].cause, got[0].elem) ==
                        (C.ST_TRAP, cause, elem), f"case 0x{htag:x}: model gives {got}, "
                                                  f"worked out {cause} element {elem}")
            await self.send(frames)
            await self.drain()
            await self.check_vrf_now(f"after fault case 0x{htag:x}")
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
