"""Reset during a restore (the commit chapter's trap sequence: a reset in any
state returns to TS_IDLE with an empty history buffer, and the VRF clear
after reset rewrites every register). An FMA of a whole LMUL 8 group traps
on its last element behind loads, so its restore has many entries; rst_ni is
asserted a swept number of cycles after ctl.flush, before the TRAP response.
Expected after the reset: the reset state (every register zero, VL 0,
sequence numbers from 0: the register dump compared with the model's reset
state), then a checked sequence with a trap and its rollback runs normally.
Precondition: in at least four of the six rounds the reset was asserted
after the flush and before the TRAP response (the last delays may outlast a
short restore). Memory written before the reset is taken as it is
(no store is in flight)."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapResetRestore(OgvTrapBase):
    async def trap_frames(self, rnd):
        g = self.g
        vlmax = 8 * g.vlen // 32
        return vlmax, [E.setvl(vlmax, 32, 8), E.load(0, 0x4000), E.load(8, 0x8000 + rnd * 0x40),
                       E.load(16, 0xA000), E.settrap(C.OF),
                       E.load(24, 0xC000 + rnd * 0x40),
                       E.fma(C.MUL, 8, 0, 0, htag=0x700 + rnd),  # TRAP FP, last element
                       E.fma(C.ADD, 16, 24, 24)]                 # FLUSHED

    async def body(self):
        g = self.g
        vlmax = 8 * g.vlen // 32
        a = [ONE32] * vlmax
        a[vlmax - 1] = BIG32
        self.set_memory(0x4000, pack(a, 32))
        hit = 0
        delays = (1, 2, 3, 4, 6, 9)
        for rnd, delay in enumerate(delays):
            _, frames = await self.trap_frames(rnd)
            self.watch.clear()
            await self.send(frames)
            t0 = self.probe.cycle
            while not self.watch.flushes and self.probe.cycle - t0 < 5000:
                await self.cycles(1)
            if not self.watch.flushes:
                self.fail(f"round {rnd}: no flush within 5000 cycles")
                return
            await self.cycles(delay)
            early = self.watch.rsp_cycle(0x700 + rnd)
            hit += early is None
            await self.reset_dut(cycles=2)
            self.sb.mem.data[:] = bytes(self.env.mem.mem)
            self.probe.last_progress = self.probe.cycle
            self.logger.info(f"round {rnd}: reset {delay} cycles after the flush, "
                             + ("before the TRAP response" if early is None else
                                f"after the TRAP response (cycle {early})"))
            await self.check_vrf_now(f"round {rnd}: reset state after a reset "
                                     f"{delay} cycles after the flush")
        self.check_precondition(hit >= 4, f"the reset fell between the flush and the TRAP "
                                          f"response in {hit} of {len(delays)} rounds")
        # after the last reset: a trap and its rollback from the reset state
        _, frames = await self.trap_frames(99)
        await self.send(frames + [E.clrtrap(), E.settrap(0)])
        await self.drain()
        await self.check_vrf_now("trap after the resets")
