"""A trap while older committed stores still wait for their write responses
(the programming model's trap rules and the commit chapter's FENCE and
committed stores): several stores commit and send AW and W, the B channel is
held, then an FMA traps (OF on one element) with a younger store, FMA and
load behind it. Expected: the TRAP response comes while the older stores'
B responses are still held (a trap does not wait for committed stores); the
younger store never reaches AW or W; once B is released the older stores'
data is in memory, one of them answers SLVERR on one beat and gets its
BUS_ERROR response after its own OK (scoreboard); the register file after
the trap equals the model's. Precondition: at the TRAP response fewer B
responses than AW bursts had been seen."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapOlderStores(OgvTrapBase):
    async def body(self):
        rng = self.cfg.rng("oldst")
        g = self.g
        bb = g.beat_bytes
        bch = self.env.mem.wr.b_channel
        for rnd in range(4):
            lmul = rng.choice((2, 4, 8))
            vlmax = lmul * g.vlen // 32
            k = rng.randrange(vlmax)
            a = [ONE32] * vlmax
            a[k] = BIG32
            src = 0x4000 + rnd * 0x1000
            self.set_memory(src, pack(a, 32))
            base = 0x20000 + rnd * 0x2000
            nst = 3
            err_st = rng.randrange(nst)
            ea = base + err_st * 0x400 + rng.randrange(lmul * g.vreg_bytes)
            self.set_write_error(ea - ea % bb, C.RESP_SLVERR)
            await self.send([E.setvl(vlmax, 32, lmul), E.load(0, src), E.load(8, 0x9000),
                             E.load(16, 0xA000), E.settrap(C.OF), E.fence()])
            await self.drain()
            self.watch.clear()
            bch.clear_pause_generator()
            bch.pause = True
            htag = 0x300 + rnd
            frames = [E.store(8 if s % 2 else 16, base + s * 0x400, htag=0x200 + s)
                      for s in range(nst)]
            frames += [E.fma(C.MUL, 16, 0, 0, htag=htag),         # TRAP FP at element k
                       E.store(16, base + 0x1000, htag=htag + 1),  # FLUSHED
                       E.fma(C.ADD, 24, 8, 8),                     # FLUSHED
                       E.load(8, 0xB000)]                          # FLUSHED
            await self.send(frames)
            t0 = self.probe.cycle
            while self.watch.rsp_cycle(htag) is None and self.probe.cycle - t0 < 3000:
                await self.cycles(1)
            t_rsp = self.watch.rsp_cycle(htag)
            n_aw = len(self.watch.aw)
            n_b = len(self.watch.b)
            self.check_precondition(t_rsp is not None and n_b < n_aw,
                                    f"round {rnd}: TRAP response at {t_rsp} with {n_b} B of "
                                    f"{n_aw} AW bursts (the older stores' B must still be "
                                    f"held)")
            await self.cycles(rng.randint(5, 60))
            bch.pause = False
            self.env.mem.apply_backpressure()
            await self.send([E.clrtrap(), E.settrap(0), E.fence()])
            await self.drain()
            self.check_not_written(base + 0x1000, lmul * g.vreg_bytes,
                                   f"round {rnd}: FLUSHED store")
            self.logger.info(f"round {rnd}: TRAP response with {n_b} of {n_aw} B seen, "
                             f"element {k}, SLVERR on store {err_st}")
            await self.check_vrf_now(f"round {rnd} (trap element {k})")
