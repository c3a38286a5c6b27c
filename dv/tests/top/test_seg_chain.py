"""Chaining and rollback of segmented accesses:

1. Chaining: a unit-stride segmented load (NF 3) feeds FMAs on each of its
   field groups (MACC of fields 0 and 1 into field 2, ADD of fields 0 and 1
   into a fourth group), and a segmented store (NF 2) writes the two results
   interleaved; strips back to back in FP32, FP64 and FP16, so that the FMAs
   start on the first field beats while later ones are still landing and the
   store reads beats as the FMAs write them. A strided segmented load feeds
   an FMA the same way.
2. Rollback: a DIV whose divide-by-zero trap is enabled (long latency) is
   followed by segmented loads (written while the DIV runs), FMAs on their
   fields and a segmented store of the results; the DIV traps at commit,
   every younger field group is restored (register file against the model)
   and the store never reaches memory (no W byte in its range: bus watch).
3. A segmented load that traps on a late segment after it wrote earlier
   blocks of every field group, with a chained FMA and segmented store
   behind it: the field groups and the FMA's destination are restored, the
   store writes nothing.

Responses, memory and registers against the model."""

import pyuvm

from env.ogv_bus_watch import OgvBusWatch
from env.ogv_seg_base import OgvSegBase
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

FMT = {16: C.FP16, 32: C.FP32, 64: C.FP64}


@pyuvm.test()
class TestSegChain(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 4
        cfg.rd_jitter = 8

    def build_phase(self):
        super().build_phase()
        self.watch = OgvBusWatch("watch", self, self.dut, self.cfg)

    async def body(self):
        rng = self.cfg.rng("segchain")
        g = self.g
        for sew in (16, 32, 64):
            fmt = FMT[sew]
            vals = [rand_fp(fmt, rng, p_special=0.05, p_sub=0.05)
                    for _ in range(0x3000 * 8 // sew)]
            self.set_memory(0x2000 + 0x3000 * (sew // 32), pack(vals, sew))
        await self.send(self.preload_frames())
        # ---- 1: chaining, strips back to back
        frames = []
        for sew in (32, 64, 16):
            fmt = FMT[sew]
            nb = sew // 8
            lmul = 2
            vl = self.vlmax(sew, lmul)
            src = 0x2000 + 0x3000 * (sew // 32)
            frames.append(self.setvl(vl, sew, lmul))
            for s in range(4):
                v = 0 if s % 2 == 0 else 16          # fields v, v+2, v+4; result v+6
                a = src + s * vl * 3 * nb + (1 if sew == 16 else 0) * nb
                dst = 0x14000 + 0x800 * s + 0x2000 * (sew // 32) + 3
                frames += [self.seg_load(v, a, sew, 3),
                           E.fma(C.MACC, v + 4, v, v + 2, fmt=fmt),
                           E.fma(C.ADD, v + 6, v, v + 2, fmt=fmt),
                           self.seg_store(v + 4, dst, sew, 2)]
            # strided segments feeding an FMA and a unit-stride store
            frames += [self.seg_load(8, src + 0x40, sew, 2, stride=5 * 2 * nb),
                       E.fma(C.MUL, 12, 8, 10, fmt=fmt),
                       E.store(12, 0x1E000 + 0x400 * (sew // 16), sew=sew)]
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now("after the chained strips")
        # ---- 2: rollback behind a trapping DIV
        lo, hi = 0x1C000, 0x1D000
        self.watch.clear()
        vl = self.vlmax(32, 1)
        frames = [E.settrap(C.DZ), self.setvl(vl, 32, 1),
                  E.misc(C.MVVF, 28, 0, 0, fmt=C.FP32, scalar=0x3F800000),
                  E.misc(C.MVVF, 29, 0, 0, fmt=C.FP32, scalar=0),
                  E.div(C.DIV, 30, 29, 28, fmt=C.FP32, htag=0xD1),     # 1 / 0: DZ, trap
                  self.seg_load(0, 0x5000, 32, 4, htag=0xD2),          # FLUSHED
                  E.fma(C.MACC, 3, 0, 1, fmt=C.FP32),
                  self.seg_load(8, 0x5101, 32, 8, htag=0xD3),
                  self.seg_store(2, lo + 0x10, 32, 2, htag=0xD4),
                  self.seg_store(8, lo + 0x200, 32, 8),
                  E.clrtrap(), E.settrap(0)]
        got = {r.htag: r for r in self.predict(frames) if r is not None}
        self.expect(got.get(0xD1) is not None and got[0xD1].status == C.ST_TRAP and
                    got[0xD1].cause == C.C_FP, f"DIV trap: model gives {got.get(0xD1)}")
        self.expect(all(got.get(h) is not None and got[h].status == C.ST_FLUSHED
                        for h in (0xD2, 0xD3, 0xD4)), "younger commands FLUSHED")
        await self.send(frames)
        await self.drain()
        written = self.watch.written_in(lo, hi)
        self.check(not written, f"a FLUSHED segmented store wrote {len(written)} bytes, "
                                f"first 0x{written[0]:x}" if written else "")
        seg_writes = self.watch.writes_to(set(range(0, 16 * (g.vlen // (64 * g.nlanes)))))
        self.logger.info(f"rollback: {len(seg_writes)} VRF writes to v0..v15 around the "
                         f"trap")
        await self.check_vrf_now("after the DIV trap")
        # ---- 3: a segmented load trapping on a late segment, chained work behind
        bb = g.beat_bytes
        vl = self.vlmax(16, 2)
        base = 0x9000 + 5
        nbytes = vl * 4 * 2
        beat = base - base % bb + ((base % bb + nbytes - 1) // bb) * bb  # its last beat
        self.set_read_error(beat, C.RESP_SLVERR)
        self.watch.clear()
        frames = [self.setvl(vl, 16, 2),
                  self.seg_load(16, base, 16, 4, htag=0xE1),
                  E.fma(C.ADD, 24, 16, 18, fmt=C.FP16),
                  self.seg_store(20, lo + 0x400, 16, 2),
                  E.clrtrap()]
        r = [x for x in self.predict(frames) if x is not None and x.htag == 0xE1]
        self.expect(r and (r[0].status, r[0].cause, r[0].elem) ==
                    (C.ST_TRAP, C.C_LOAD_SLVERR, (max(0, beat - base) // 2) // 4),
                    f"late-segment trap: model gives {r}")
        await self.send(frames)
        await self.drain()
        written = self.watch.written_in(lo, hi)
        self.check(not written, f"a FLUSHED segmented store wrote {len(written)} bytes")
        await self.check_vrf_now("after the late-segment trap")
