"""Uncorrectable VRF error on an operand read as a machine check (the
programming model's machine checks: no rollback, younger work flushed,
reported once). A double-bit error is injected through SAF_INJECT into the
first word a load writes in one lane; OF traps are enabled, so every write
behind the older may-trap instructions saves its old value. An FMA whose
first operand is that word completes MCHECK with cause ECC_UE (model); a
younger FMA writer and a store behind it are FLUSHED and the store never
reaches AXI; the safety manager counts one uncorrectable error
(SAF_CNT(2) = 1); after CLRTRAP the register file equals the model's except
the destinations of the machine-checked FMA and of the flushed writer
(unspecified). Then the same word is read by an FMA behind an older FMA that
traps (OF): the reader is FLUSHED whatever its read found, and the
uncorrectable error is counted at most once (it is counted only if the
reader read before the flush)."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestMcheckEccOperand(OgvTrapBase):
    async def body(self):
        rng = self.cfg.rng("eccmc")
        g = self.g
        n32 = g.vlen // 32
        self.set_memory(0x5000, pack([ONE32] * (4 * n32), 32))
        big = [ONE32] * n32
        big[rng.randrange(n32)] = BIG32
        self.set_memory(0x5800, pack(big, 32))
        await self.send([E.setvl(n32, 32, 1), E.load(5, 0x5000), E.load(2, 0x5800),
                         E.settrap(C.OF), E.fence()])
        await self.drain()
        lane = rng.randrange(g.nlanes)
        await self.reg_write(C.REG_SAF_INJECT, (lane << 8) | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
        await self.send([E.load(6, 0x5000), E.fence()])
        await self.drain()
        self.sb.model.inject_ecc_ue(6, 0, lane)
        self.watch.clear()
        await self.send([E.fma(C.MUL, 3, 5, 5),                  # OK, may trap: saves
                         E.fma(C.ADD, 7, 6, 5, htag=0xEC0),       # MCHECK ECC_UE
                         E.fma(C.ADD, 9, 5, 5, htag=0xEC1),       # FLUSHED writer
                         E.store(5, 0x20000, htag=0xEC2),         # FLUSHED
                         E.clrtrap()])
        await self.drain()
        await self.cycles(10)
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        self.check(cnt == 1, f"operand machine check: SAF_CNT(2) {cnt}, expected 1")
        self.check_not_written(0x20000, g.vreg_bytes, "FLUSHED store")
        await self.check_vrf_now("after the operand machine check")
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE, 0)
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_ECC_UE)
        # the word is still damaged: a reader flushed by an older trap
        await self.send([E.setvl(n32, 32, 1),
                         E.fma(C.MUL, 10, 2, 2, htag=0xEC3),      # TRAP FP (OF)
                         E.fma(C.ADD, 11, 6, 5, htag=0xEC4),      # FLUSHED
                         E.clrtrap(), E.load(6, 0x5000), E.settrap(0), E.fence()])
        await self.drain()
        await self.cycles(10)
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        self.check(cnt <= 1, f"flushed reader: SAF_CNT(2) {cnt}, expected at most 1")
        self.logger.info(f"flushed reader of the damaged word: SAF_CNT(2) = {cnt}")
        await self.check_vrf_now("after the flushed reader")
