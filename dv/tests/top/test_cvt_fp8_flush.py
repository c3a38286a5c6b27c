"""A flush while FP8 conversions are in flight (the precise-trap rule: at a
trap, the trapping instruction's and every younger instruction's
destinations are restored or never written; every older result is
written), with the flush-write sweeps of dv/env/ogv_flush_wr_base.py and
two FP8 writer kinds: a narrowing FP32 LMUL 8 to E4M3 conversion with SAT 1
(two destination registers, four passes per destination beat) and a
widening E5M2 LMUL 2 to FP32 conversion (eight destination registers, one
source beat feeding four destination beats). For each kind a trap-first
sweep (an older trapping FP16 LMUL 8 FMA, the conversion's write cycles
moved one cycle per case across the flush cycle) and a writer-first sweep
(the conversion older, an NV-trapping FMA 0, 2, ... 20 cycles behind it):
every register compared with the reference model after each case, every
response in order (TRAP, FLUSHED, OK), and the write watch's rules."""

import pyuvm

from env.ogv_cvt8_sweep import cvt8_frame
from env.ogv_flush_wr_base import SRC_POOL, WD, WS, OgvFlushWrBase, Writer
from model import consts as C
from model import encode as E

FP8_WRITERS = {
    "cvt8_narrow": Writer("cvt8_narrow", 32, 8, 2, "fma_slow", "gap"),
    "cvt8_widen": Writer("cvt8_widen", 8, 2, 8, "fma_slow", "gap"),
}


@pyuvm.test()
class TestCvtFp8Flush(OgvFlushWrBase):
    KINDS = ("cvt8_narrow", "cvt8_widen")

    def configure(self, cfg):
        super().configure(cfg)
        cfg.units = cfg.units | {"MISC"}

    @staticmethod
    def x_geom(w, xkind):
        """(SEW, LMUL) of X: the trap base's, but an FP32 FMA X beside the
        widening writer (an FMA at SEW 8 is illegal)."""
        if xkind == "fma_slow":
            return 16, 8
        return (32 if w.sew == 8 else w.sew), 1

    def source_frames(self, w):
        """W's source v24 (LMUL 8 at SEW 8 or 32) from random memory."""
        return [E.setvl_any(self.vlmax(w.sew, 8), w.sew, 8),
                E.seg_load(WS, SRC_POOL, sew=w.sew), E.fence()]

    def w_frames(self, w, n, htag):
        vl = self.vlmax(w.sew, w.lmul)
        f = [E.setvl_any(vl, w.sew, w.lmul)]
        if w.name == "cvt8_narrow":
            return f + [cvt8_frame(WD, WS, C.T_FP32, 0, 0, sat=1, rm=C.RNE, htag=htag)]
        return f + [cvt8_frame(WD, WS, 0, C.T_FP32, 1, rm=C.RNE, htag=htag)]

    async def body(self):
        await self.setup_mpu()
        n = 0
        for name in self.KINDS:
            w = FP8_WRITERS[name]
            await self.send(self.source_frames(w))
            await self.drain()
            n += await self.sweep_trap_first(w, n)
            n += await self.sweep_writer_first(w, n)
