"""Machine-check rollback behind an FMA with an uncorrectable operand
(commit chapter, Machine checks and History buffer: save decision; the
programming model's machine checks). A double-bit error is injected
through SAF_INJECT into the first word of v16 (one lane) that a load
writes; an FMA of the group v16-v23 (FP32, LMUL 8: sixteen beats) reads it
and completes MCHECK with cause ECC_UE (model). Right behind it, at LMUL 1,
two independent FMAs (1 + 1 into v8, 1 x 1 into v9) issue; both complete
FLUSHED. With two FMA pipes both write their destinations before ctl.flush
(the second pipe runs them beside the long FMA); with one pipe they follow
its last beat, and only the first is required to write before ctl.flush
(checked on the VRF write ports; in the safety-monitor configuration on
seed 12 v8 writes both beats, v9 none). After CLRTRAP and a rewrite of the damaged word, v8 and
v9 hold their old values (the model's); the machine-checked FMA's
destination v24-v31 is unspecified. The uncorrectable error is counted
once. Two rounds: traps disabled and OF enabled."""

import pyuvm

from env.ogv_mcheck_base import ONE32, OgvMcheckRollback
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

SRC = 0x7000


@pyuvm.test()
class TestMcheckRestoreEcc(OgvMcheckRollback):
    async def after_mcheck(self, label):
        await self.send([E.clrtrap(), E.setvl(self.g.vlen // 32, 32, 1), E.load(16, SRC),
                         E.fence()])
        await self.drain()

    async def body(self):
        g = self.g
        vl8 = 8 * g.vlen // 32
        rng = self.cfg.rng("eccmc")
        self.set_memory(SRC, pack([ONE32] * vl8, 32))
        writers = {"FMA v8": (8, 1), "FMA v9": (9, 1)}
        for rnd, en in enumerate((0, C.OF)):
            label = f"ECC round {rnd} (trap enables 0x{en:x})"
            await self.give_old([8, 9], 1, 0x8000, f"old{rnd}")
            lane = rng.randrange(g.nlanes)
            await self.send([E.setvl(vl8, 32, 8), E.load(16, SRC), E.settrap(en), E.fence()])
            await self.drain()
            await self.reg_write(C.REG_SAF_INJECT,
                                 (lane << C.SAF_LANE_LSB) | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
            await self.send([E.setvl(g.vlen // 32, 32, 1), E.load(16, SRC), E.fence()])
            await self.drain()
            self.sb.model.inject_ecc_ue(16, 0, lane)
            await self.rollback_case(label, [E.setvl(vl8, 32, 8),
                                             E.fma(C.ADD, 24, 16, 16, htag=0xEC8 + rnd)],
                                     [E.setvl(g.vlen // 32, 32, 1),
                                      E.fma(C.ADD, 8, 12, 12, htag=0xECA + rnd),
                                      E.fma(C.MUL, 9, 12, 12, htag=0xECC + rnd)], writers,
                                     None if g.nfma > 1 else {"FMA v8"})
            await self.source_once(label, C.FS_ECC_UE)
