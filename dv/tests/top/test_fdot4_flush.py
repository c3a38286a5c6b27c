"""A flush in flight across an FDOT4 writer (FP32 destination beats of an
FDOT4 at LMUL 8, vector-vector and vector-scalar), with the flush-write
base's sweeps (dv/env/ogv_flush_wr_base.py): a trap-first sweep (an older
load that meets an MPU hole traps while the FDOT4's write cycles move one
cycle per case across the flush cycle: destination beats written before
the flush and restored, cut by it, or never written) and a writer-first
sweep (the FDOT4 older, an NV-trapping FMA 0, 2, ... 20 cycles behind it:
every FDOT4 beat written). Every register compared with the reference
model after each case, every response in order (TRAP, FLUSHED, OK), and
the write watch's rules (one flush per case; no writer grant and only
history restores from the flush to the TRAP response; each destination
beat written at most once, exactly once when the FDOT4 is older)."""

import pyuvm

from env.ogv_flush_wr_base import WD, WS, OgvFlushWrBase, Writer
from model import encode as E

FDOT4_WRITERS = {
    "fdot4": Writer("fdot4", 32, 8, 8, "mpu", "gap"),
    "fdot4_vs": Writer("fdot4_vs", 32, 8, 8, "mpu", "gap"),
}


@pyuvm.test()
class TestFdot4Flush(OgvFlushWrBase):
    KINDS = tuple(FDOT4_WRITERS)

    def w_frames(self, w, n, htag):
        if w.name not in FDOT4_WRITERS:
            return super().w_frames(w, n, htag)
        f = [E.setvl(self.vlmax(32, 8), 32, 8)]
        if w.name == "fdot4":
            return f + [E.fdot4(WD, WS, WS, n % 2, n // 2 % 2, rm=n % 5, htag=htag)]
        return f + [E.fdot4(WD, 0, WS, 1, 0, rm=n % 5, scalar=0x3C38BC40, htag=htag)]

    async def body(self):
        await self.setup_mpu()
        n = 0
        for name in self.KINDS:
            w = FDOT4_WRITERS[name]
            await self.send(self.source_frames(w))
            await self.drain()
            n += await self.sweep_trap_first(w, n)
            n += await self.sweep_writer_first(w, n)
