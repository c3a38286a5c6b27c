"""Faults of segmented loads and stores (no fault-only-first): an MPU
permission fault, SLVERR and DECERR, each on the first segment and on a
later one, unit stride and strided, NF 2 to 8 at SEW 8 to 64; an MPU fault
racing a read error in one segmented load (the lower element wins: read
error first, MPU fault first, and both in one segment on different bus
beats); store permission faults on the first and a later segment (the store
writes nothing); write errors of committed segmented stores (one BUS_ERROR
response each). Every trap reports the segment index of the lowest faulting
element (worked out here from the addresses and checked against the model,
which checks the design), younger commands are FLUSHED, and the register
file is compared with the model after every trap: every field group the
trapping load wrote is restored.

MPU regions (two, so that the safety-monitor configuration has them):
[0, 0x1FFFF] and [0x21000, 0x3FFFF] read-write; the page 0x20000 is
not permitted. A read-error beat never shares its bus beat with a byte the
MPU does not permit (the load does not read such a beat: load-store unit
chapter, Known weaknesses)."""

import pyuvm

from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
REGIONS = [(0x00000, 0x1FFFF, RW), (0x21000, 0x3FFFF, RW)]
GAP = 0x20000


@pyuvm.test()
class TestSegFaults(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 16

    def seg_of(self, base, first_byte, nb, nf):
        """Segment of the lowest element with a byte at or above first_byte
        in a unit-stride access at base."""
        return (max(0, first_byte - base) // nb) // nf

    async def trap_case(self, label, frames, htag, cause, seg):
        """Send frames (the faulting command has host tag htag), then a
        FLUSHED store, CLRTRAP, and compare the register file."""
        frames = frames + [E.store(30, 0x1F000, sew=32), E.clrtrap()]
        got = [r for r in self.predict(frames) if r is not None and r.htag == htag]
        self.expect(len(got) == 1 and (got[0].status, got[0].cause, got[0].elem) ==
                    (C.ST_TRAP, cause, seg), f"{label}: model gives {got}, worked out "
                    f"cause {cause} segment {seg}")
        self.n_cases += 1
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now(label)

    async def body(self):
        rng = self.cfg.rng("segfaults")
        g = self.g
        bb = g.beat_bytes
        self.n_cases = 0
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        await self.send(self.preload_frames())
        area = 0x2000
        for k in range(24):
            nf = 2 + k % 7
            sew = (8, 16, 32, 64)[k % 4]
            nb = sew // 8
            lmul = rng.choice(self.lmuls_for(nf))
            vd = rng.choice(self.vds_for(nf, lmul))
            vl = self.vlmax(sew, lmul)
            nbytes = vl * nf * nb
            later = k % 2 == 1
            kind = ("mpu", "slverr", "decerr")[(k // 2) % 3]
            htag = 0x600 + k
            pre = [self.setvl(vl, sew, lmul)]
            if kind == "mpu":
                # the access runs into the page that is not permitted
                if later:
                    j = rng.randrange(1, vl)
                    e = j * nf + rng.randrange(nf)
                else:
                    e = rng.randrange(nf)
                base = GAP - e * nb - rng.randrange(nb)
                seg = self.seg_of(base, GAP, nb, nf)
                frame = self.seg_load(vd, base, sew, nf, htag=htag)
                cause = C.C_LOAD_PERM
            else:
                base = area + rng.randrange(bb)
                nbus = (base % bb + nbytes - 1) // bb + 1
                # later: a beat that starts at or after segment 1
                kmin = -(-(base % bb + nf * nb) // bb)
                kb = rng.randrange(kmin, nbus) if later and kmin < nbus else 0
                beat = base - base % bb + kb * bb
                resp = C.RESP_SLVERR if kind == "slverr" else C.RESP_DECERR
                self.set_read_error(beat, resp)
                seg = self.seg_of(base, beat, nb, nf)
                frame = self.seg_load(vd, base, sew, nf, htag=htag)
                cause = C.C_LOAD_SLVERR if kind == "slverr" else C.C_LOAD_DECERR
                area += 0x1000
            await self.trap_case(f"{kind} NF {nf} SEW {sew} at segment {seg}",
                                 pre + [frame, E.fma(C.ADD, 30, 30, 30, fmt=C.FP32)
                                        if sew == 32 else E.store(vd, 0x1E000, sew=32)],
                                 htag, cause, seg)
        # strided: a read error on the bus beat of segment j (j = 0, later)
        for k, (sew, nf, j) in enumerate(((16, 3, 0), (32, 4, 3), (64, 2, 5), (8, 8, 2))):
            nb = sew // 8
            j = min(j, self.vlmax(sew, 1) - 1)
            stride = 0x100 + nb * k
            base = area + 4 * nb
            beat = (base + j * stride) - (base + j * stride) % bb
            self.set_read_error(beat, C.RESP_DECERR if k % 2 else C.RESP_SLVERR)
            area += 0x1000
            htag = 0x680 + k
            await self.trap_case(f"strided read error NF {nf} SEW {sew} at segment {j}",
                                 [self.setvl(8, sew, 1),
                                  self.seg_load(8, base, sew, nf, stride=stride, htag=htag)],
                                 htag, C.C_LOAD_DECERR if k % 2 else C.C_LOAD_SLVERR, j)
        # an MPU fault racing a read error in one segmented load (NF 4, SEW 32,
        # 16-byte segments; the last one runs into the page not permitted)
        seg_b = 16
        for k, (err_seg, mpu_seg) in enumerate(((1, 5), (5, 2), (3, 3))):
            base = GAP - mpu_seg * seg_b - 8  # field 2 of mpu_seg is at the gap
            e_beat = base + err_seg * seg_b
            e_beat -= e_beat % bb
            if err_seg <= mpu_seg and e_beat + bb > GAP:
                continue  # the error beat would share the beat not permitted
            self.set_read_error(e_beat, C.RESP_SLVERR)
            if err_seg <= mpu_seg:
                cause, seg = C.C_LOAD_SLVERR, self.seg_of(base, e_beat, 4, 4)
            else:
                cause, seg = C.C_LOAD_PERM, mpu_seg
            htag = 0x6A0 + k
            await self.trap_case(f"MPU fault at segment {mpu_seg} racing a read error at "
                                 f"segment {err_seg}",
                                 [self.setvl(8, 32, 2), self.seg_load(8, base, 32, 4,
                                                                     htag=htag)],
                                 htag, cause, seg)
        # store permission: the first segment, a later one, strided
        for k, (sew, nf, e, stride) in enumerate(((16, 2, 1, None), (32, 3, 7, None),
                                                  (64, 4, 0, 0x2000), (8, 5, 0, -0x800))):
            nb = sew // 8
            if stride is None:
                base = GAP - e * nb
                seg = e // nf
            else:  # strided: from the gap, or from above it down into it
                base = GAP + 0x10 if stride > 0 else 0x21018
                seg = 0 if stride > 0 else 1
            htag = 0x6C0 + k
            await self.trap_case(f"store permission NF {nf} SEW {sew} at segment {seg}",
                                 [self.setvl(4, sew, 1),
                                  self.seg_store(8, base, sew, nf, stride=stride, htag=htag)],
                                 htag, C.C_STORE_PERM, seg)
        # write errors of committed segmented stores: one BUS_ERROR each
        frames = []
        for k, (sew, nf) in enumerate(((32, 2), (8, 7), (64, 3))):
            base = 0x1A000 + 0x400 * k + bb - 5
            self.set_write_error(base - base % bb + bb,
                                 C.RESP_SLVERR if k % 2 == 0 else C.RESP_DECERR)
            frames += [self.setvl(4, sew, 1), self.seg_store(16, base, sew, nf,
                                                            htag=0x6E0 + k)]
        frames.append(E.fence())
        await self.send(frames)
        await self.drain()
        self.expect(self.n_cases >= 30, f"{self.n_cases} trap cases run")
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
