"""Trap rollback of FP8 conversions (programming model, traps;
history-buffer restore): a conversion that traps on an enabled flag leaves
its whole destination group with the values held before it, every element
below and above the trapping one included, for a narrowing conversion (FP32
LMUL 8 to E4M3, overflow with SAT 0, OF), a narrowing into a one-register
group (FP16 to E5M2, signaling NaN, NV) and a widening conversion (E5M2 LMUL
2 to FP32, eight destination registers, signaling NaN, NV), each with the
trapping element in the last source beat so that every earlier beat has
been written before the trap is taken. A younger conversion and a chained
store of the trapping destination complete FLUSHED; after CLRTRAP the
destination and memory match the model (which writes nothing for the
trapping instruction)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import cvt8_frame, dst_regs, widths
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

FP32, FP16 = C.T_FP32, C.T_FP16
# (stype, dtype, F8A, SAT, LMUL, filler, trapping element, enable)
CASES = [
    (FP32, 0, 0, 0, 8, 0x3F800000, 0x44000000, C.OF),    # 512: E4M3 overflow
    (FP16, 0, 1, 1, 1, 0x3C00, 0x7C01, C.NV),            # signaling NaN
    (0, FP32, 1, 0, 2, 0x3C, 0x7D, C.NV),                # E5M2 signaling NaN
]


@pyuvm.test()
class TestCvtFp8Rollback(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        rng = self.cfg.rng("cvt_fp8_rollback")
        g = self.g
        frames = []
        for n, (st, dt, f8a, sat, lmul, fill, bad, en) in enumerate(CASES):
            sw, dw = widths(st, dt)
            dregs = dst_regs(st, dt, lmul)
            vlmax = lmul * g.vlen // sw
            src = [fill ^ rng.getrandbits(3) for _ in range(vlmax)]
            k = vlmax - 1 - rng.randrange(min(vlmax, g.beat_bytes * 8 // sw))
            src[k] = bad
            addr = 0x8000 + 0x2000 * n
            self.set_memory(addr, pack(src, sw))
            vs2, vd = 16, 0
            old = 0x1000 + 0x400 * n  # random old destination contents
            frames += [E.settrap(0),
                       E.setvl_any(dregs * g.vlen // dw, dw, dregs),
                       E.seg_load(vd, old, sew=dw),
                       E.setvl_any(vlmax, sw, lmul),
                       E.seg_load(vs2, addr, sew=sw),
                       E.fence(),
                       E.settrap(en),
                       cvt8_frame(vd, vs2, st, dt, f8a, sat, rng.randrange(5),
                                  htag=0x100 + n),                        # TRAP
                       cvt8_frame(vd + 8 if dregs < 8 else 8, vs2, st, dt, f8a, sat,
                                  htag=0x180 + n),                        # FLUSHED
                       E.setvl_any(dregs * g.vlen // dw, dw, dregs),
                       E.seg_store(vd, 0x20000 + 0x1000 * n, sew=dw),    # FLUSHED
                       E.clrtrap(), E.settrap(0),
                       E.seg_store(vd, 0x28000 + 0x1000 * n, sew=dw)]    # old values
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now("after the trapping FP8 conversions")
