"""Quiesce under traffic (clock gating chapter, Quiesce handshake): the
random command mix of the random-mix tests (every class, traps with history
restores, gathers and scatters, random back-pressure on every channel)
runs with the scrubber enabled at its shortest interval, while a
background sequence raises ``quiesce_req_i`` at random cycles (every 200
to 1,500 cycles) and holds it 64 to 300 cycles after the acknowledge.

Checked by the quiesce monitor in every cycle: the acknowledge rises only
with the request held and after every accepted command's response, every
B and every last R beat; while acknowledged no command beat is accepted,
no AR, AW or W is valid and nothing arrives on R, B or m_rsp; it falls
after the request falls. While quiesced (each time): STATUS.QUIESCED 1,
the register block answers (REG_ID), every present region counts a gated
cycle in every cycle (PERF_GATED), and SCRUB_STATUS does not move (the
scrubber is paused). After each drop the stream continues; every response,
the register dumps after traps and the final dump against the model. At
least three quiesce handshakes must have completed (else failure)."""

import cocotb
import pyuvm

from env.ogv_cg_base import OgvCgBase
from env.ogv_mix_base import OgvMixBase
from model import scrub as S


@pyuvm.test()
class TestQuiesceTraffic(OgvMixBase, OgvCgBase):
    async def quiescer(self, rng):
        while self.running:
            await self.cycles(rng.randint(200, 1500))
            if not self.running:
                break
            t = await self.quiesce(f"quiesce {self.nq}", hold=rng.randint(64, 300),
                                   scrub=True)
            if t is not None:
                self.nq += 1

    async def body(self):
        rng = self.cfg.rng("qtraffic")
        self.nq = 0
        await self.reg_write(S.REG_SCRUB_INTERVAL, 0)
        await self.reg_write(S.REG_SCRUB_CTRL, S.SCRUB_EN)
        await self.shadow_apply()
        self.running = True
        task = cocotb.start_soon(self.quiescer(rng))
        await OgvMixBase.body(self)
        await self.drain()
        self.running = False
        await task
        self.logger.info(f"quiesce handshakes completed under traffic: {self.nq}")
        self.check(self.nq >= 3, f"only {self.nq} quiesce handshakes completed (expected >= 3)")
        await self.reg_write(S.REG_SCRUB_CTRL, 0)
        await self.shadow_apply()
