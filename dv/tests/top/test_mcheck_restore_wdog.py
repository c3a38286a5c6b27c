"""Machine-check rollback behind a watchdog expiry (commit chapter, Machine
checks and History buffer: save decision; command front end chapter,
watchdog; the programming model's machine checks). With WDOG_LIMIT 400, a
load whose read data returns only after 2,500 cycles stalls at the head of
the completion queue and completes MCHECK with cause WATCHDOG (arranged in
the model before it is sent). Two independent FMAs behind it (1 + 1 into
v20, 1 x 1 into v21) complete their writes long before the expiry (checked
on the VRF write ports before ctl.flush) and complete FLUSHED. After the
late read data has drained and CLRTRAP, v20 and v21 hold their old values
(the model's); the load's destination v26 is unspecified. The watchdog
source is counted once."""

import pyuvm

from env.ogv_mcheck_base import OgvMcheckRollback
from model import consts as C
from model import encode as E

LIMIT = 400
LATE = 2500


@pyuvm.test()
class TestMcheckRestoreWdog(OgvMcheckRollback):
    async def after_mcheck(self, label):
        self.env.mem.apply_backpressure()  # the configured read latency again
        await self.cycles(LATE)
        await self.reg_write(C.REG_WDOG_LIMIT, 0)
        await self.shadow_apply()

    async def body(self):
        writers = {"FMA v20": (20, 1), "FMA v21": (21, 1)}
        await self.give_old([20, 21], 1, 0x8000, "old")
        await self.reg_write(C.REG_WDOG_LIMIT, LIMIT)
        await self.shadow_apply()
        self.env.mem.rd.latency = LATE
        self.env.mem.rd.jitter = 0
        self.sb.model.expect_mcheck(C.C_WATCHDOG)
        await self.rollback_case("watchdog", [E.load(26, 0xA000, htag=0x3D0)],
                                 [E.fma(C.ADD, 20, 12, 12, htag=0x3D1),
                                  E.fma(C.MUL, 21, 12, 12, htag=0x3D2)], writers)
        await self.source_once("watchdog", C.FS_WATCHDOG)
