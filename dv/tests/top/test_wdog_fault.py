"""Command watchdog at the top level: WDOG_LIMIT programmed over AXI4-Lite and
applied through the shadow set (read back); ordinary traffic with the
watchdog on raises nothing. A load whose read data returns only after far
more than the limit stalls the oldest command: one watchdog report
(FSRC_WATCHDOG) within a few cycles of the limit counted from the load's AR
handshake, fault level 3 on ``fault_level_o`` and SAF_LEVEL, SAF_SYND bit 3,
SAF_FIRST SRC 3, SAF_CNT(3) = 1, STATUS.WATCHDOG, IRQ_STATUS.FAULT and
``irq_fault_o``. Per the programming model a watchdog expiry is a machine
check: the stalled load completes MCHECK with cause WATCHDOG and the unit
traps until CLRTRAP (expected response from the scoreboard's machine-check
hook). Recovery: after the late read data has returned, CLRTRAP and a load
of the same register complete OK. Disabling the watchdog and clearing
SAF_SYND bit 3 clears the level."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import OgvFaultMon, sig_val
from model import consts as C
from model import encode as E

WDOG = 400     # cycles
SLOW = 3000    # read latency of the stalled load, cycles
MARGIN = 16    # cycles allowed between the AR handshake and the start of the stall count


@pyuvm.test()
class TestWdogFault(OgvBaseTest):
    async def body(self):
        g = self.g
        mon = OgvFaultMon(self.dut, self.probe, ["wdog_fault"])
        if mon.missing:
            self.fail(f"cannot run: report probes {mon.missing} of ogv_top not visible")
            return
        mon.start()
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        await self.reg_write(C.REG_WDOG_LIMIT, WDOG)
        await self.shadow_apply()
        lim = await self.reg_read(C.REG_WDOG_LIMIT)
        self.check(lim == WDOG, f"WDOG_LIMIT reads {lim}, written {WDOG}")
        n = g.vlen // 32
        # ordinary traffic: no expiry
        frames = [E.setvl(n, 32, 1)]
        for k in range(12):
            frames += [E.load(k, 0x2000 + 0x100 * k, sew=32),
                       E.fma(C.ADD, 16 + k, k, k), E.store(16 + k, 0x8000 + 0x100 * k, sew=32)]
        await self.send(frames)
        await self.drain()
        self.check(not mon.reports["wdog_fault"] and sig_val(self.dut.fault_level_o) == 0,
                   f"watchdog report during ordinary traffic at {mon.reports['wdog_fault']}")
        # a load whose data is late
        mon.clear()
        self.env.mem.rd.latency = SLOW
        self.env.mem.rd.jitter = 0
        await self.send([E.load(3, 0x4000, sew=32, htag=0x3D0)])
        seq = (self.sb.model.seq - 1) & 0xFFFF
        mon.on_report["wdog_fault"] = lambda c: self.sb.machine_check(seq, C.C_WATCHDOG)
        while not mon.ar:
            await self.cycles(1)
        t_ar = mon.ar[0]
        while not mon.reports["wdog_fault"] and self.probe.cycle - t_ar < SLOW - 200:
            await self.cycles(1)
        reps = mon.reports["wdog_fault"]
        if not reps:
            self.fail(f"no watchdog report within {SLOW - 200} cycles of the load's AR "
                      f"(limit {WDOG})")
        else:
            dt = reps[0] - t_ar
            await self.cycles(12)  # the outputs follow the report
            self.logger.info(f"WATCHDOG report {dt} cycles after the stalled load's AR "
                             f"(limit {WDOG}); fault_level_o 3 after "
                             f"{mon.level_at.get(3, -1) - reps[0]} cycles, irq_fault_o after "
                             f"{(mon.irq_at or -1) - reps[0]} cycles")
            self.check(WDOG - MARGIN <= dt <= WDOG + MARGIN,
                       f"watchdog report {dt} cycles after the AR, limit {WDOG} "
                       f"(+-{MARGIN})")
        await self.cycles(20)
        self.env.mem.rd.latency = self.cfg.rd_latency  # later reads: ordinary latency
        self.env.mem.rd.jitter = self.cfg.rd_jitter
        self.check(len(reps) == 1, f"{len(reps)} watchdog reports for one stall")
        self.check(sig_val(self.dut.fault_level_o) == 3,
                   f"fault_level_o {sig_val(self.dut.fault_level_o)}, expected 3")
        self.check(sig_val(self.dut.irq_fault_o) == 1, "irq_fault_o low after the watchdog")
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << C.FS_WATCHDOG, f"SAF_SYND 0x{synd:x}, expected 0x8")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 3, f"SAF_LEVEL {lvl}, expected 3")
        first = await self.reg_read(C.REG_SAF_FIRST)
        self.check(first == C.SAF_FIRST_VALID | C.FS_WATCHDOG, f"SAF_FIRST 0x{first:08x}")
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_WATCHDOG)
        self.check(cnt == 1, f"SAF_CNT(3) {cnt}, expected 1")
        st = await self.reg_read(C.REG_STATUS)
        self.check(st & C.STAT_WATCHDOG, f"STATUS 0x{st:x} lacks WATCHDOG")
        irq = await self.reg_read(C.REG_IRQ_STATUS)
        self.check(irq & C.IRQ_FAULT, f"IRQ_STATUS 0x{irq:x} lacks FAULT")
        await self.drain()
        # Recovery as the programming model gives it: the interconnect still
        # answers, so software waits for the late read data (drained and
        # discarded by the load-store unit) before it sends further memory
        # commands. The memory's read latency is still SLOW for every burst:
        # a load sent before the late burst returns would stall past the
        # limit as well.
        while self.probe.cycle < t_ar + SLOW + MARGIN:
            await self.cycles(1)
        # the destination of the machine-checked load is unspecified: rewrite it
        await self.send([E.clrtrap(), E.load(3, 0x4000, sew=32), E.fence()])
        await self.drain()
        # disable the watchdog, clear the source: the level drops
        await self.reg_write(C.REG_WDOG_LIMIT, 0)
        await self.shadow_apply()
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_WATCHDOG)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0,
                   f"level {lvl} / fault_level_o {sig_val(self.dut.fault_level_o)} after "
                   f"clearing the watchdog source")
        self.check(sig_val(self.dut.irq_fault_o) == 0, "irq_fault_o high after the clear")
