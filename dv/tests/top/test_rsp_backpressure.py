"""m_rsp back-pressure: TREADY low 90% of the time while short commands stream
in without gaps; no response may be lost, duplicated or reordered, and
s_cmd back-pressure must follow (the command queue fills)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestRspBackpressure(OgvBaseTest):
    def configure(self, cfg):
        cfg.rsp_bp = 0.9
        cfg.cmd_gap = 0.0

    async def body(self):
        rng = self.cfg.rng("rspbp")
        frames = [E.setvl(self.g.vlen // 32, 32, 1)]
        for n in range(200):
            r = rng.random()
            if r < 0.4:
                frames.append(E.fma(rng.randrange(12), rng.randrange(16), rng.randrange(16),
                                    rng.randrange(16), htag=n))
            elif r < 0.6:
                frames.append(E.getflags(htag=n))
            elif r < 0.75:
                frames.append(E.load(rng.randrange(16, 32), rng.randrange(0x1000, 0x8000),
                                     htag=n))
            elif r < 0.85:
                frames.append(E.store(rng.randrange(16, 32), rng.randrange(0x9000, 0x10000),
                                      htag=n))
            else:
                frames.append(E.setrm(rng.randrange(5), htag=n, supp=rng.random() < 0.5))
        frames.append(E.fma(C.ADD, 0, 0, 0))
        await self.send(frames)
        await self.drain()
        # the command stream must have been held off while responses backed up
        p = self.probe
        self.check(len(p.rsp_cycles) > 0 and len(p.cmd_cycles) > 0, "no traffic seen")
        self.check(p.cmd_stalls > 0, "s_cmd never back-pressured while m_rsp was held off")
