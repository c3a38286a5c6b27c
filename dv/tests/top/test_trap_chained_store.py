"""An enabled FP trap on one element of an FMA whose chained store has already
read its first beat (the programming model's trap rules; the requirements'
first corner case). The FMA covers a whole LMUL 4 or 8 group and overflows
(OF enabled) on one element in its last beats, and on a second, higher one in
some rounds; the store of its destination chains behind it and reads the
first beats while the FMA still runs. At the trap the store's buffer entries
are dropped: no AW and no W byte for its address range ever appears on AXI,
and the memory model is unchanged there. The TRAP response gives cause FP,
the lowest trapping element and the instruction's flags; the store and the
commands behind it complete FLUSHED until CLRTRAP; the FMA destination holds
its old value afterwards (a second store of it, a register dump right after
each round and the end-of-test dump compare the register file with the
model). Precondition, checked on the store path's read events (sb_st: a
beat taken from the VRF or from a result bus): the store read a beat of the
destination before the TRAP response."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE = {32: 0x3F800000, 64: 0x3FF0000000000000}
BIG = {32: 0x7F7FFFFF, 64: 0x7FEFFFFFFFFFFFFF}
FMT = {32: C.FP32, 64: C.FP64}


@pyuvm.test()
class TestTrapChainedStore(OgvTrapBase):
    async def body(self):
        rng = self.cfg.rng("chst")
        g = self.g
        rounds = [(64, 8), (32, 8), (64, 4), (32, 4), (32, 8), (64, 8)]
        for n, (sew, lmul) in enumerate(rounds):
            vlmax = lmul * g.vlen // sew
            nbytes = vlmax * sew // 8
            k = vlmax - 1 - rng.randrange(max(1, vlmax // 4))  # in the last beats
            a = [ONE[sew]] * vlmax
            a[k] = BIG[sew]
            if n % 2 and k > 2:  # a second, lower trapping element is the one reported
                k2 = k - 2
                a[k2] = BIG[sew]
            src = 0x4000 + n * 0x800
            st = 0x20000 + n * 0x1000
            self.set_memory(src, pack(a, sew))
            dst = 16
            frames = [E.setvl(vlmax, sew, lmul),
                      E.load(8, src, sew=sew),
                      E.load(dst, 0x8000 + n * 0x400, sew=sew),  # old destination values
                      E.fence(),
                      E.settrap(C.OF),
                      E.fma(C.MUL, dst, 8, 8, fmt=FMT[sew], htag=0x100 + n),  # TRAP FP
                      E.store(dst, st, sew=sew, htag=0x200 + n),   # chained: FLUSHED
                      E.fma(C.ADD, 24, 8, 8, fmt=FMT[sew]),        # FLUSHED
                      E.clrtrap(),
                      E.settrap(0),
                      E.store(dst, st + 0x800, sew=sew, htag=0x300 + n),  # old values
                      E.fence()]
            self.watch.clear()
            await self.send(frames)
            await self.drain()
            self.check_not_written(st, nbytes, f"round {n}: FLUSHED store 0x{0x200 + n:x}")
            await self.check_vrf_now(f"round {n} (trap element {k})")
            t_rsp = self.watch.rsp_cycle(0x100 + n)
            slots = set(self.group_slots(dst, lmul))
            early = [c for c, s in self.watch.st_reads
                     if s in slots and t_rsp is not None and c < t_rsp]
            self.check_precondition(t_rsp is not None and early,
                                    f"round {n}: no store-data read of v{dst} before the "
                                    f"TRAP response (cycle {t_rsp})")
            self.logger.info(f"round {n}: SEW {sew} LMUL {lmul} trap element {k}: "
                             f"{len(early)} store-data beats read before the TRAP response")
