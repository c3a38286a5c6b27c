"""Machine-check rollback behind a division (commit chapter, Machine checks
and History buffer: save decision; divide and square root chapter, Faults
and injection; the programming model's machine checks). SAF_INJECT arms a
residue error of the divide unit (pipe 3, block BLK_DIV, lane 0, sub 0), so
the next division (FP32, LMUL 2, every element iterated) completes MCHECK
with cause RESIDUE (set in the model when it is sent). Right behind it an
independent FMA (1 + 1 into v10-v11) and a load (v14-v15) issue and write
their destinations while the division iterates (checked on the VRF write
ports before ctl.flush); both complete FLUSHED. After CLRTRAP both
destinations hold their old values (the model's); the division's own
destination v6-v7 is unspecified. The residue source is counted once. Two
rounds: traps disabled (the division is allocated into an empty queue and
the younger instructions save because the queue holds it) and OF enabled
(every instruction may trap)."""

import pyuvm

from env.ogv_mcheck_base import OgvMcheckRollback
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

THREE32, ONE5_32 = 0x40400000, 0x3FC00000


@pyuvm.test()
class TestMcheckRestoreDiv(OgvMcheckRollback):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    def head_sent(self):
        self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)

    async def body(self):
        vb = self.g.vreg_bytes
        vl2 = 2 * self.g.vlen // 32
        rng = self.cfg.rng("divmc")
        self.set_memory(0x6000, pack([THREE32 + rng.randrange(1 << 16) for _ in range(vl2)], 32))
        self.set_memory(0x6400, pack([ONE5_32 + rng.randrange(1 << 16) for _ in range(vl2)], 32))
        writers = {"FMA": (10, 2), "LOAD": (14, 2)}
        for rnd, en in enumerate((0, C.OF)):
            label = f"division round {rnd} (trap enables 0x{en:x})"
            await self.give_old([10, 14], 2, 0x8000, f"old{rnd}")
            self.new_data(0x9000, 2 * vb, f"new{rnd}")
            await self.send([E.setvl(vl2, 32, 2), E.load(2, 0x6000), E.load(4, 0x6400),
                             E.settrap(en), E.fence()])
            await self.drain()
            await self.inject(3, 0, C.BLK_DIV, 0)
            await self.rollback_case(label, [E.div(C.DIV, 6, 2, 4, htag=0x6D0 + rnd)],
                                     [E.fma(C.ADD, 10, 12, 12, htag=0x6D8 + rnd),
                                      E.load(14, 0x9000, htag=0x6DC + rnd)], writers)
            await self.source_once(label, C.FS_RESIDUE)
