"""FP8 conversions chained with loads, FMAs and stores (beat-level chaining
through the scoreboard, no fences): strips of a SEW-8 load of FP8 data ->
widening conversion to FP32 -> FP32 FMA y = a x x + y -> narrowing
conversion of the FP32 result back to FP8 (SAT 1 and 0, both formats) ->
SEW-8 store, issued back to back with register groups reused across strips
(RAW, WAR and WAW hazards on the conversion's source and destination
groups), at LMUL 1 and 2 of the FP8 source; and an FP16 variant (widening
to FP16 feeding an FP16 FMA, narrowed again from FP16). Memory and
registers are checked against the reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import cvt8_frame
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

FP32, FP16 = C.T_FP32, C.T_FP16


@pyuvm.test()
class TestCvtFp8Chain(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        rng = self.cfg.rng("cvt_fp8_chain")
        g = self.g
        frames = []
        base_x, base_y, base_o = 0x8000, 0x14000, 0x20000
        # (FP8 source LMUL, wide type, FP8 format, SAT, strips)
        for lmul8, wide, f8a, sat, strips in ((2, FP32, 0, 1, 4), (1, FP32, 1, 0, 4),
                                              (2, FP16, 1, 1, 3), (1, FP16, 0, 0, 3)):
            dw = 32 if wide == FP32 else 16
            fmt = C.FP32 if wide == FP32 else C.FP16
            lw = lmul8 * dw // 8        # LMUL of the wide group (8 or 4, or 4 or 2)
            vl = lmul8 * g.vlen // 8
            n = vl * strips
            # FP8 inputs: mostly finite values, a few NaNs and (E5M2) infinities
            xs = [rng.getrandbits(8) if rng.random() < 0.1 else
                  (rng.getrandbits(1) << 7) | rng.randrange(0x08, 0x70) for _ in range(n)]
            self.set_memory(base_x, bytes(xs))
            self.set_memory(base_y, pack([rand_fp(fmt, rng, p_special=0.02, p_sub=0.02)
                                          for _ in range(n)], dw))
            a = rand_fp(fmt, rng, p_special=0, p_sub=0)
            for s in range(strips):
                # FP8 source, wide x, wide y, FP8 result: aligned, and no
                # conversion's destination overlaps its source group
                if lw == 8:
                    x8, xw, yw, o8 = (0, 8, 16, 4) if s % 2 == 0 else (2, 24, 16, 6)
                else:
                    x8, xw, yw, o8 = (0, 8, 12, 4) if s % 2 == 0 else (2, 24, 28, 6)
                frames += [E.setvl_any(vl, 8, lmul8),
                           E.seg_load(x8, base_x + s * vl, sew=8),
                           cvt8_frame(xw, x8, 0, wide, f8a),           # FP8 -> wide
                           E.setvl_any(vl, dw, lw),
                           E.seg_load(yw, base_y + s * vl * dw // 8, sew=dw),
                           E.fma(C.MACC, yw, 0, xw, fmt=fmt, scalar=a),  # y = a x + y
                           cvt8_frame(o8, yw, wide, 0, f8a, sat,
                                      rm=rng.randrange(5)),              # wide -> FP8
                           E.setvl_any(vl, 8, lmul8),
                           E.seg_store(o8, base_o + s * vl, sew=8)]
            base_x += 0x1000
            base_y += 0x2000
            base_o += 0x1000
        await self.send(frames)
