"""The FMA beat counter (PERF_FMA, registers chapter: FMA beats executed)
against the beats of the commands sent: FMA-class commands at VL = VLMAX
(every beat of the destination group active) in FP64, FP32 and FP16/BF16
(a 16-bit beat runs two passes and counts once), LMUL 1, 2, 4 and 8,
vector-vector and vector-scalar, sent back to back so that both pipes
launch in the same cycles (main configuration). Each batch's count is the
difference of two PERF_FMA reads taken with the unit idle; the expected
count is the destination beats of the batch (LMUL registers of
VLEN / beat width beats each). Values: the reference model (responses and
the register dump)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

REG_PERF_FMA = 0x048  # registers chapter, register map


@pyuvm.test()
class TestPerfFmaCount(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def body(self):
        rng = self.cfg.rng("perffma")
        g = self.g
        beats_per_reg = g.vreg_bytes // g.beat_bytes
        for sew, fmts in ((32, (C.FP32,)), (64, (C.FP64,)), (16, (C.FP16, C.BF16))):
            for lmul in (1, 2, 4, 8):
                vlmax = lmul * g.vlen // sew
                fmt = fmts[lmul % len(fmts)]
                src = 0x1000
                self.set_memory(src, pack([rand_fp(fmt, rng, p_special=0, p_sub=0)
                                           for _ in range(2 * vlmax)], sew))
                regs = list(range(0, 32, lmul))
                frames = [E.setvl(vlmax, sew, lmul), E.load(regs[1 % len(regs)], src, sew=sew),
                          E.load(regs[2 % len(regs)], src + vlmax * sew // 8, sew=sew)]
                await self.send(frames)
                await self.drain()
                before = await self.reg_read(REG_PERF_FMA)
                n_instr = 12
                batch = []
                for i in range(n_instr):
                    scalar = rand_fp(fmt, rng, p_special=0, p_sub=0) if i % 3 == 2 else None
                    vd = regs[(3 + i % 2) % len(regs)] if len(regs) > 3 else regs[0]
                    batch.append(E.fma(rng.choice((C.ADD, C.MUL, C.MACC)), vd,
                                       regs[1 % len(regs)], regs[2 % len(regs)], fmt=fmt,
                                       scalar=scalar, htag=i))
                await self.send(batch)
                await self.drain()
                after = await self.reg_read(REG_PERF_FMA)
                got = (after - before) & 0xFFFFFFFF
                want = n_instr * lmul * beats_per_reg
                self.logger.info(f"SEW {sew} LMUL {lmul}: PERF_FMA counted {got} beats, "
                                 f"{want} expected")
                self.check(got == want, f"SEW {sew} LMUL {lmul}: PERF_FMA counted {got} "
                           f"beats for {n_instr} commands, {want} expected")
