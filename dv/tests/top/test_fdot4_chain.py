"""Chaining of FP8 data: strips of SEW-8 loads of a and b, FDOT4 into an FP32
accumulator group and an FP32 store of it, issued back to back (SETVL
between the SEW-8 loads and the SEW-32 FDOT4 and store does not drain the
pipes), so that the loads, FDOT4 and the store overlap; LMUL 8, 2 and 1,
vector-vector and vector-scalar, every format pair, register groups reused
across strips (RAW, WAR and WAW hazards at beat granularity), and a strip
whose accumulator is the result of the previous strip's FDOT4 (FDOT4 to
FDOT4 chaining). Memory and every response against the reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fp8_stim import FORMAT_PAIRS, dot_elem
from env.ogv_stim import pack
from env.ogv_wr_watch import OgvWrWatch
from model import encode as E


@pyuvm.test()
class TestFdot4Chain(OgvBaseTest):
    def build_phase(self):
        super().build_phase()
        self.ww = OgvWrWatch("ww", self, self.dut, self.cfg)

    def check_overlap(self, gy):
        """Beat-level overlap of the first strip's load, FDOT4 and store."""
        bpr = self.g.vlen // (64 * self.g.nlanes)
        slots = set(range(gy * bpr, (gy + 8) * bpr))
        ld = [c for c, n, sl, gnt in self.ww.reqs if gnt and n == "ld" and sl in slots]
        fd = [c for c, n, sl, gnt in self.ww.reqs if gnt and n.startswith("fma")
              and sl in slots]
        st = [c for c, sl in self.ww.st_reads if sl in slots]
        if not self.check(ld and fd and st, f"chain: writes or store reads of v{gy} not "
                          f"seen (load {len(ld)}, FDOT4 {len(fd)}, store {len(st)})"):
            return
        self.logger.info(f"chain, first strip: accumulator load writes {ld[0]}..{ld[-1]}, "
                         f"FDOT4 writes {fd[0]}..{fd[-1]}, store reads {st[0]}..{st[-1]}")
        self.check(fd[0] < ld[-1], f"chain: the FDOT4's first write (cycle {fd[0]}) is not "
                   f"before the accumulator load's last write ({ld[-1]})")
        self.check(st[0] < fd[-1], f"chain: the store's first read (cycle {st[0]}) is not "
                   f"before the FDOT4's last write ({fd[-1]})")

    async def body(self):
        rng = self.cfg.rng("fdot4_chain")
        g = self.g
        frames = []
        base_a, base_b, base_y = 0x4000, 0x10000, 0x20000
        for lmul, strips in ((8, 4), (2, 6), (1, 8)):
            n = lmul * g.vlen // 32  # dot products per strip
            fa, fb = FORMAT_PAIRS[lmul % 4]
            elems = [dot_elem(fa, fb, rng, rng.choice(("random", "random", "cancel", "zero")))
                     for _ in range(n * strips)]
            self.set_memory(base_a, pack([e[0] for e in elems], 32))
            self.set_memory(base_b, pack([e[1] for e in elems], 32))
            self.set_memory(base_y, pack([e[2] for e in elems], 32))
            for s in range(strips):
                ga, gb, gy = (0, 8, 16) if s % 2 == 0 else (16, 24, 0)
                if lmul == 8:
                    ga, gb, gy = (0, 8, 16) if s % 2 == 0 else (24, 0, 8)
                off = s * n * 4
                fa, fb = FORMAT_PAIRS[(s + lmul) % 4]
                scalar = None
                if s % 3 == 2:
                    scalar = rng.getrandbits(32)
                frames += [E.setvl_any(4 * n, 8, lmul),
                           E.seg_load(ga, base_a + off, sew=8),
                           E.seg_load(gb, base_b + off, sew=8),
                           E.setvl(n, 32, lmul),
                           E.load(gy, base_y + off, sew=32),
                           E.fdot4(gy, ga, gb, fa, fb, rm=rng.randrange(5), scalar=scalar)]
                if s % 4 == 3:  # the next FDOT4 accumulates onto this result
                    frames.append(E.fdot4(gy, gb, ga, fb, fa, rm=rng.randrange(5)))
                frames.append(E.store(gy, base_y + off, sew=32))
                if lmul == 8 and s == 0:  # the first strip alone, under the write watch
                    self.ww.clear()
                    await self.send(frames)
                    await self.drain()
                    self.check_overlap(gy)
                    frames = []
            base_a += 0x2000
            base_b += 0x2000
            base_y += 0x2000
        await self.send(frames)
