"""A flush in the cycle a writer requests its VRF write, under random AXI
back-pressure (AR, R, AW, W, B), random read latency and jitter, command
gaps and response back-pressure: random cases of every writer kind of
dv/env/ogv_flush_wr_base.py (FMA FP32 and FP16 beats, MIN, convert, DIV,
SQRT, unit-stride and strided loads), trap first (X an NV-trapping FMA of
one register or of an FP16 LMUL 8 group, or a load into an MPU hole) or
writer first, 0 to 20 cycles apart, the read latency drawn per case from
4 to 40 cycles. Every register is compared with the reference model after
each case, every response in order, and the write watch's rules hold.
Precondition: in some cases the flush cut a trap-first writer's writes."""

import pyuvm

from env.ogv_flush_wr_base import TRAP_FIRST, WRITER_FIRST, WRITERS, OgvFlushWrBase


@pyuvm.test()
class TestFlushWrBp(OgvFlushWrBase):
    QUIET = False
    NCASES = 48

    async def body(self):
        await self.setup_mpu()
        rng = self.cfg.rng("flush_wr_bp")
        names = sorted(WRITERS)
        cut = before = 0
        loaded = None
        for n in range(self.NCASES):
            w = WRITERS[rng.choice(names)]
            if loaded != w.sew:
                await self.send(self.source_frames(w))
                await self.drain()
                loaded = w.sew
            order = rng.choice((TRAP_FIRST, WRITER_FIRST))
            xkind = (rng.choice(("fma_fast", "fma_slow", "mpu")) if order == TRAP_FIRST
                     else "fma_fast")
            rec = await self.run_case(n, w, order, xkind, rng.randrange(21),
                                      latency=rng.randint(4, 40), rng=rng)
            if order == TRAP_FIRST:
                cut += rec["cut"]
                before += bool(rec["before"])
        self.logger.info(f"{self.NCASES} cases: {before} trap-first cases with writer writes "
                         f"before the flush, {cut} cut by it")
        self.check_precondition(cut, "no trap-first case where the flush cut the writer's "
                                     "writes")
