"""Watchdog machine check with younger work behind the stalled command (the
programming model's machine checks; the commit chapter's watchdog source).
A load whose read data returns only long after WDOG_LIMIT stalls the oldest
command; an older FMA with OF enabled (it may trap, so the writes behind it
save) has committed OK before it; a chained FMA that reads the load's
destination and a store of that FMA's destination sit behind it. Expected:
the load completes MCHECK with cause WATCHDOG (arranged in the model before
it is sent), the FMA and the store FLUSHED, the store never reaches AW or W,
exactly one watchdog report (SAF_CNT(3) = 1); after CLRTRAP the register
file equals the model's except the destinations of the load and the flushed
FMA, which are unspecified (no rollback); the late read data is drained and
a checked sequence of loads, FMAs and stores runs afterwards."""

import pyuvm

from env.ogv_fault_mon import OgvFaultMon
from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

WDOG = 400
SLOW = 2500
ONE32 = 0x3F800000


@pyuvm.test()
class TestMcheckWdog(OgvTrapBase):
    async def body(self):
        g = self.g
        mon = OgvFaultMon(self.dut, self.probe, ["wdog_fault"])
        if mon.missing:
            self.fail(f"cannot run: report probes {mon.missing} of ogv_top not visible")
            return
        mon.start()
        lmul = 4
        vlmax = lmul * g.vlen // 32
        self.set_memory(0x4000, pack([ONE32] * vlmax, 32))
        await self.reg_write(C.REG_WDOG_LIMIT, WDOG)
        await self.shadow_apply()
        await self.send([E.setvl(vlmax, 32, lmul), E.load(0, 0x4000), E.load(8, 0x5000),
                         E.load(12, 0x6000), E.settrap(C.OF), E.fence()])
        await self.drain()
        mon.clear()
        self.watch.clear()
        await self.send([E.fma(C.MUL, 4, 0, 0, htag=0x3C0)])   # OK: committed, kept
        await self.drain()
        self.env.mem.rd.latency = SLOW
        self.env.mem.rd.jitter = 0
        self.sb.model.expect_mcheck(C.C_WATCHDOG)
        await self.send([E.load(8, 0x7000, htag=0x3C1),         # stalls: MCHECK WATCHDOG
                         E.fma(C.ADD, 12, 8, 8, htag=0x3C2),    # FLUSHED
                         E.store(12, 0x20000, htag=0x3C3)])     # FLUSHED
        await self.drain()
        self.env.mem.rd.latency = self.cfg.rd_latency
        self.env.mem.rd.jitter = self.cfg.rd_jitter
        await self.cycles(SLOW)  # the late read data arrives and is drained
        reps = mon.reports["wdog_fault"]
        self.check(len(reps) == 1, f"{len(reps)} watchdog reports for one stall, expected 1")
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_WATCHDOG)
        self.check(cnt == 1, f"SAF_CNT(3) {cnt}, expected 1")
        self.check_not_written(0x20000, lmul * g.vreg_bytes, "FLUSHED store")
        await self.reg_write(C.REG_WDOG_LIMIT, 0)
        await self.shadow_apply()
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_WATCHDOG)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.check_vrf_now("after the watchdog machine check")
        await self.send([E.setvl(vlmax, 32, lmul), E.load(8, 0x7000), E.load(12, 0x8000),
                         E.fma(C.ADD, 16, 8, 12), E.store(16, 0x21000), E.settrap(0),
                         E.fence()])
        await self.drain()
        await self.check_vrf_now("after the checked sequence")
