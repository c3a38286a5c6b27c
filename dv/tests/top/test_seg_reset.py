"""Reset under segmented traffic: segmented unit-stride and strided loads and
stores (NF 2 to 8), FMAs chained on their field groups and fault-only-first
loads that trim at a protected page (so that the front end's decode hold is
active) are in flight when rst_ni is asserted, at a random cycle, four
times. After each reset the unit must leave reset idle (VL 0, SEQ from 0,
the register file zero, the MPU regions cleared) and a checked sequence of
segmented and fault-only-first accesses runs against the model. Memory
written by stores around a reset is taken as it is (the specification does
not define which of them completed)."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
PAGE = 0x18000
REGIONS = [(0x00000, PAGE - 1, RW), (PAGE + 0x1000, 0x3FFFF, RW)]


@pyuvm.test()
class TestSegReset(OgvSegBase):
    def traffic(self, rng):
        frames = []
        for s in range(10):
            nf, sew, lmul, vd = self.draw_shape(rng)
            nb = sew // 8
            vl = self.vlmax(sew, lmul)
            frames.append(self.setvl(vl, sew, lmul))
            r = s % 4
            if r == 0:
                frames += [self.seg_load(vd, 0x1000 + 0x600 * s + 3, sew, nf),
                           self.seg_store(vd, 0x1A000 + 0x600 * s + 1, sew, nf)]
            elif r == 1:
                frames += [self.seg_load(vd, 0x2000 + 0x40 * s, sew, nf, stride=nf * nb + nb),
                           self.seg_store(vd, 0x1B000 + 0x40 * s, sew, nf, stride=-nf * nb)]
            elif r == 2:
                # a trim at the protected page: the decode hold is on
                frames += [self.seg_load(vd, PAGE - 0x48, sew, nf, fof=1),
                           self.seg_store(vd, 0x1C000 + 0x100 * s, sew, nf)]
            else:
                frames += [self.setvl(self.vlmax(32, 2), 32, 2),
                           self.seg_load(0, 0x3000 + 0x100 * s, 32, 3),
                           E.fma(C.MACC, 4, 0, 2, fmt=C.FP32),
                           self.seg_store(2, 0x1D000 + 0x100 * s, 32, 2)]
        return frames

    async def program_mpu(self):
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)

    async def body(self):
        rng = self.cfg.rng("segreset")
        g = self.g
        for rnd in range(4):
            await self.program_mpu()
            await self.send(self.preload_frames() + self.traffic(rng))
            await ClockCycles(self.dut.clk, rng.randint(5, 300))
            await self.reset_dut(cycles=rng.randint(1, 8))
            self.sb.model.mpu = []  # the register block's regions are reset too
            self.sb.mem.data[:] = bytes(self.env.mem.mem)
            self.probe.last_progress = self.probe.cycle
            # a checked sequence from the reset state (VL 0 first)
            frames = [E.getflags(htag=0x10),
                      self.seg_load(0, 0x1003, 32, 2, fof=1, htag=0x11),  # VL 0: RESULT 0
                      self.seg_store(4, 0x30000 + 0x400 * rnd, 32, 2),  # VL 0: nothing
                      self.setvl(g.vlen // 16, 16, 1),
                      self.seg_load(8, 0x2005, 16, 5),
                      E.fma(C.ADD, 13, 8, 9, fmt=C.FP16),
                      self.seg_store(12, 0x30100 + 0x400 * rnd, 16, 2),
                      self.seg_store(8, 0x30200 + 0x400 * rnd, 16, 5, stride=-10)]
            got = {r.htag: r for r in self.predict(frames) if r is not None}
            self.expect(got.get(0x11) is not None and got[0x11].result == 0 and
                        got[0x11].seq == 1, f"after reset: model gives {got.get(0x11)}")
            await self.send(frames)
            await self.drain()
            await self.check_vrf_now(f"after reset {rnd}")
