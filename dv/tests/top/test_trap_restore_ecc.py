"""An uncorrectable word found by a restore (the programming model's trap
rules; the commit chapter's restore): a double-bit error is injected through
SAF_INJECT into the first word a load writes in one lane of v7; an FMA with
OF enabled then overwrites v7 and traps on one element (it reports after its
last beat is written, so the damaged old word has been saved with its check
bits). The restore writes the damaged word back and finds it uncorrectable:
the FMA completes MCHECK with cause ECC_UE and the trap's flags and element
(model), the FMA behind it is FLUSHED, the safety manager counts one
uncorrectable error, and after CLRTRAP and a rewrite of v7 (the restore
put the damaged word back) the register file equals the model's except the
unspecified destination of the flushed FMA. Precondition: the trapping FMA wrote the
damaged beat before its response (VRF write ports)."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapRestoreEcc(OgvTrapBase):
    async def body(self):
        rng = self.cfg.rng("rstecc")
        g = self.g
        n32 = g.vlen // 32
        for rnd in range(2):
            k = rng.randrange(n32)
            a = [ONE32] * n32
            a[k] = BIG32
            self.set_memory(0x5000, pack([ONE32] * n32, 32))
            self.set_memory(0x5800 + rnd * 0x100, pack(a, 32))
            await self.send([E.setvl(n32, 32, 1), E.load(5, 0x5000),
                             E.load(2, 0x5800 + rnd * 0x100), E.fence()])
            await self.drain()
            lane = rng.randrange(g.nlanes)
            await self.reg_write(C.REG_SAF_INJECT,
                                 (lane << 8) | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
            await self.send([E.load(7, 0x5000), E.fence()])
            await self.drain()
            self.sb.model.inject_ecc_ue(7, 0, lane)
            self.watch.clear()
            htag = 0xE70 + rnd
            await self.send([E.settrap(C.OF),
                             E.fma(C.MUL, 7, 2, 2, htag=htag),       # MCHECK ECC_UE at k
                             E.fma(C.ADD, 9, 5, 5, htag=htag + 8),   # FLUSHED
                             E.clrtrap(), E.settrap(0)])
            await self.drain()
            await self.cycles(10)
            t_rsp = self.watch.rsp_cycle(htag)
            w = self.watch.writes_to({self.slot(7, 0)}, hi=t_rsp)
            self.check_precondition(t_rsp is not None and w,
                                    f"round {rnd}: no write of v7 beat 0 before the response")
            cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
            self.check(cnt == 1, f"round {rnd}: SAF_CNT(2) {cnt}, expected 1")
            await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE, 0)
            await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_ECC_UE)
            # the restored v7 still holds the damaged word: rewrite it before the dump
            await self.send([E.load(7, 0x5000), E.fence()])
            await self.drain()
            await self.check_vrf_now(f"round {rnd}: after the restore machine check")
