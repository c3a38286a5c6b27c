"""Back-to-back quiesce and resume (clock gating chapter, Quiesce handshake:
four-phase handshake; dropping the request resumes; dropping it before the
acknowledge ends the drain).

A stream of loads, FMAs, misc operations and stores is sent continuously
while the request is raised again in the cycle after each acknowledge
falls, 30 times, each held 1 to 40 cycles after its acknowledge (the
quiesce monitor checks every rise, the drain and the quiesced cycles; the
handshakes with no command accepted since the previous one are counted and
printed). Then ten requests
dropped before their acknowledge (1 to 20 cycles after raising them, with
traffic in flight): no acknowledge may follow a dropped request, and the
stream continues. Every response and the register dump against the
model."""

import cocotb
import pyuvm

from env.ogv_cg_base import OgvCgBase
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestQuiesceB2b(OgvCgBase):
    def stream(self, rng, n):
        f = []
        for k in range(n):
            r = rng.random()
            vd = 16 + k % 8
            if r < 0.25:
                f.append(E.load(vd, 0x1000 + 0x40 * rng.randrange(64)))
            elif r < 0.6:
                f.append(E.fma(rng.choice((C.MACC, C.ADD, C.MUL)), vd, 8, 9))
            elif r < 0.8:
                f.append(E.misc(rng.choice((C.MIN, C.MAX, C.SGNJ)), vd, 8, 9))
            else:
                f.append(E.store(vd, 0x20000 + 0x100 * rng.randrange(256)))
        return f

    async def body(self):
        rng = self.cfg.rng("qb2b")
        g = self.g
        d = self.dut
        n32 = g.vlen // 32
        await self.send([E.setvl(n32, 32, 1), E.load(8, 0x1000), E.load(9, 0x2000), E.fence()])
        await self.drain()
        sender = cocotb.start_soon(self.send(self.stream(rng, 600)))
        prev_frames = self.qmon.frames
        stalled = 0
        for k in range(30):
            t = await self.quiesce(f"back to back {k}", hold=rng.randint(1, 40),
                                   checks=(k % 10 == 0))
            if t is None:
                break
            if self.qmon.frames == prev_frames and not sender.done():
                stalled += 1
            prev_frames = self.qmon.frames
            # raise again in the cycle after the acknowledge fell
        # no progress is promised between a resume and a request one cycle later
        self.logger.info(f"handshakes with no command accepted since the previous one: "
                         f"{stalled} of 30")
        # requests dropped before the acknowledge
        for k in range(10):
            acks = len(self.qmon.acks)
            d.quiesce_req_i.value = 1
            await self.cycles(rng.randint(1, 20))
            d.quiesce_req_i.value = 0
            early = len(self.qmon.acks) > acks
            await self.cycles(rng.randint(3, 30))
            late = len(self.qmon.acks) > acks + (1 if early else 0)
            self.check(not late, f"dropped request {k}: an acknowledge after the drop")
        await sender
        await self.drain()
