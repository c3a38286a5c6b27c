"""AXI transaction timeout at the top level: AXI_TIMEOUT programmed over
AXI4-Lite and applied through the shadow set (read back); ordinary traffic
raises nothing.

Read: a load whose data returns only long after the limit gets one timeout
report (FSRC_AXI_TMO) about the limit after its AR handshake and completes
MCHECK with cause AXI_TIMEOUT (the unit traps until CLRTRAP); its late data
is drained. Write: a store whose write response is held back gets one
report; the store itself completed OK at its data. Each time: fault level 3
on ``fault_level_o`` and SAF_LEVEL, SAF_SYND bit 4, SAF_FIRST SRC 4,
SAF_CNT(4) = 1, STATUS.AXI_TIMEOUT, IRQ_STATUS.FAULT and ``irq_fault_o``.
Clearing SAF_SYND bit 4 clears the level."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import OgvFaultMon, sig_val
from model import consts as C
from model import encode as E

TMO = 300      # cycles
SLOW = 1500    # read latency of the late load / B hold time, cycles
MARGIN = 8


@pyuvm.test()
class TestAxiTimeout(OgvBaseTest):
    async def check_fault(self, mon, label):
        reps = mon.reports["tmo_fault"]
        self.check(len(reps) == 1, f"{label}: {len(reps)} timeout reports, expected 1")
        self.check(sig_val(self.dut.fault_level_o) == 3,
                   f"{label}: fault_level_o {sig_val(self.dut.fault_level_o)}, expected 3")
        self.check(sig_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << C.FS_AXI_TMO, f"{label}: SAF_SYND 0x{synd:x}, expected 0x10")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 3, f"{label}: SAF_LEVEL {lvl}, expected 3")
        first = await self.reg_read(C.REG_SAF_FIRST)
        self.check(first == C.SAF_FIRST_VALID | C.FS_AXI_TMO,
                   f"{label}: SAF_FIRST 0x{first:08x}")
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_AXI_TMO)
        self.check(cnt == 1, f"{label}: SAF_CNT(4) {cnt}, expected 1")
        st = await self.reg_read(C.REG_STATUS)
        self.check(st & C.STAT_AXI_TIMEOUT, f"{label}: STATUS 0x{st:x} lacks AXI_TIMEOUT")
        # clear the source: the level drops
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_AXI_TMO)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_AXI_TMO, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0,
                   f"{label}: level {lvl} / fault_level_o {sig_val(self.dut.fault_level_o)} "
                   f"after clearing the source")
        self.check(sig_val(self.dut.irq_fault_o) == 0, f"{label}: irq_fault_o after clear")

    async def wait_report(self, mon, t0, label):
        while not mon.reports["tmo_fault"] and self.probe.cycle - t0 < SLOW - 200:
            await self.cycles(1)
        reps = mon.reports["tmo_fault"]
        if not reps:
            self.fail(f"{label}: no timeout report within {SLOW - 200} cycles (limit {TMO})")
            return None
        dt = reps[0] - t0
        await self.cycles(12)  # the outputs follow the report
        self.logger.info(f"AXI TIMEOUT {label}: report {dt} cycles after the request "
                         f"(limit {TMO}); fault_level_o 3 after "
                         f"{mon.level_at.get(3, -1) - reps[0]}, irq_fault_o after "
                         f"{(mon.irq_at or -1) - reps[0]} cycles")
        self.check(TMO - MARGIN <= dt <= TMO + MARGIN,
                   f"{label}: report {dt} cycles after the request, limit {TMO} (+-{MARGIN})")
        return dt

    async def body(self):
        g = self.g
        mon = OgvFaultMon(self.dut, self.probe, ["tmo_fault"])
        if mon.missing:
            self.fail(f"cannot run: report probes {mon.missing} of ogv_top not visible")
            return
        mon.start()
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        await self.reg_write(C.REG_AXI_TIMEOUT, TMO)
        await self.shadow_apply()
        v = await self.reg_read(C.REG_AXI_TIMEOUT)
        self.check(v == TMO, f"AXI_TIMEOUT reads {v}, written {TMO}")
        n = g.vlen // 32
        frames = [E.setvl(n, 32, 1)]
        for k in range(12):
            frames += [E.load(k, 0x2000 + 0x100 * k, sew=32),
                       E.store(k, 0x8000 + 0x100 * k, sew=32)]
        await self.send(frames)
        await self.drain()
        self.check(not mon.reports["tmo_fault"], "timeout report during ordinary traffic")
        # ---- read timeout
        mon.clear()
        self.env.mem.rd.latency = SLOW
        self.env.mem.rd.jitter = 0
        await self.send([E.load(3, 0x4000, sew=32, htag=0x7A0)])
        seq = (self.sb.model.seq - 1) & 0xFFFF
        # the MCHECK response may follow the report within a few cycles: the
        # expectation changes in the cycle the report is seen
        mon.on_report["tmo_fault"] = lambda c: self.sb.machine_check(seq, C.C_AXI_TIMEOUT)
        while not mon.ar:
            await self.cycles(1)
        await self.wait_report(mon, mon.ar[0], "read")
        self.env.mem.rd.latency = self.cfg.rd_latency  # later reads: ordinary latency
        self.env.mem.rd.jitter = self.cfg.rd_jitter
        await self.drain()  # the MCHECK response
        await self.cycles(SLOW)  # the late data is drained
        await self.check_fault(mon, "read timeout")
        await self.send([E.clrtrap(), E.load(3, 0x4000, sew=32), E.store(3, 0x9000, sew=32),
                         E.fence()])
        await self.drain()
        # ---- write timeout: the write response is held back
        mon.clear()
        mon.on_report.clear()
        bch = self.env.mem.wr.b_channel
        bch.clear_pause_generator()
        bch.pause = True
        await self.send([E.store(4, 0xA000, sew=32, htag=0x7A1)])
        # the timeout counts from the AW being offered
        t0 = self.probe.cycle
        while not mon.awvalid and self.probe.cycle - t0 < 500:
            await self.cycles(1)
        if not mon.awvalid:
            self.fail("the store's AW was not seen")
        t_aw = mon.awvalid[0] if mon.awvalid else self.probe.cycle
        await self.wait_report(mon, t_aw, "write")
        await self.cycles(SLOW - TMO)
        bch.pause = False
        self.env.mem.apply_backpressure()
        await self.drain()
        await self.check_fault(mon, "write timeout")
        await self.reg_write(C.REG_AXI_TIMEOUT, 0)
        await self.shadow_apply()
