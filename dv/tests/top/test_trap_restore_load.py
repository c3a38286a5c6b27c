"""A trap whose restore overlaps a younger load's in-flight R beats (the
programming model's trap rules: reads already on AXI are drained and
discarded). An FMA of a whole LMUL 8 group traps (OF on one element of its
last beat; its trap enable makes each of its register-beat writes save the
old value); a younger unit-stride load into another group has its AR on AXI
before the flush (its reservation and the FMA's fit the safety-monitor
history buffer together, so it issues before the trap), and the read latency
is swept over the rounds so that its R beats arrive before, during and after
the flush and the restore. Expected: TRAP with the lowest trapping element;
the load FLUSHED; both destinations hold their old values (a register dump
right after each trap and the end-of-test dump compared with the model); no
R beat is lost or left (the AXI checker, and later loads on the same IDs).
Precondition: in at least a third of the rounds an R beat was accepted after
the flush cycle and before the TRAP response (during the restore)."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapRestoreLoad(OgvTrapBase):
    def configure(self, cfg):
        cfg.rd_jitter = 0
        cfg.r_bp = 0.0

    async def body(self):
        g = self.g
        lmul = 8
        vlmax = lmul * g.vlen // 32
        a = [ONE32] * vlmax
        a[vlmax - 1] = BIG32
        self.set_memory(0x4000, pack(a, 32))
        overlapped = 0
        lats = list(range(2, 60, 4))
        for rnd, lat in enumerate(lats):
            self.env.mem.rd.latency = self.cfg.rd_latency
            await self.send([E.setvl(vlmax, 32, lmul), E.load(0, 0x4000),
                             E.load(8, 0x9000 + rnd * 0x40), E.load(24, 0xC000 + rnd * 0x40),
                             E.settrap(C.OF), E.fence()])
            await self.drain()
            self.env.mem.rd.latency = lat
            self.watch.clear()
            htag = 0x500 + rnd
            frames = [E.fma(C.MUL, 8, 0, 0, htag=htag),        # TRAP FP, last element
                      E.load(24, 0x14000 + rnd * 0x100, htag=htag + 1),  # FLUSHED, R in flight
                      E.clrtrap(), E.settrap(0)]
            await self.send(frames)
            await self.drain()
            t_rsp = self.watch.rsp_cycle(htag)
            t_fl = self.watch.flushes[0] if self.watch.flushes else None
            during = [c for c, _, _ in self.watch.r
                      if t_fl is not None and t_rsp is not None and t_fl < c < t_rsp]
            after = [c for c, _, _ in self.watch.r if t_rsp is not None and c > t_rsp]
            overlapped += bool(during)
            self.logger.info(f"round {rnd}: read latency {lat}: flush at {t_fl}, TRAP "
                             f"response at {t_rsp}, {len(during)} R beats between them, "
                             f"{len(after)} after")
            self.env.mem.rd.latency = self.cfg.rd_latency
            await self.check_vrf_now(f"round {rnd} (read latency {lat})")
        self.check_precondition(3 * overlapped >= len(lats),
                                f"R beats between the flush and the TRAP response in only "
                                f"{overlapped} of {len(lats)} rounds")
