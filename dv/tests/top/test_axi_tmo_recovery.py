"""AXI read timeout and the recovery procedure of the programming model
(machine checks, AXI timeout). AXI_TIMEOUT is programmed through the shadow
set.

1. Late response: a load's read data returns long after the limit. The load
   completes MCHECK with cause AXI_TIMEOUT (arranged in the model before it
   is sent), a chained FMA and a store behind it are FLUSHED and the store
   never reaches AXI; one timeout report (SAF_CNT(4) = 1). The interconnect
   still answers, so the host sends CLRTRAP and goes on: once the late data
   has been drained, a stream of more loads than the configuration has read
   slots runs OK (the held slot came back), and the register file equals the
   model's except the unspecified destinations (no rollback).
2. Lost response: a load's read burst is never answered. MCHECK with cause
   AXI_TIMEOUT as above; the response may never come, so the host resets the
   block (rst_ni with the interconnect port, here the memory model, which
   drops the burst). After the reset: the reset state (register dump
   compared with the model's reset state) and a checked stream of more loads
   and stores than there are slots runs OK."""

import pyuvm

from env.ogv_fault_mon import OgvFaultMon
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

TMO = 300
SLOW = 1200


@pyuvm.test()
class TestAxiTmoRecovery(OgvTrapBase):
    async def program(self):
        await self.reg_write(C.REG_AXI_TIMEOUT, TMO)
        await self.shadow_apply()

    def stream(self, n):
        g = self.g
        frames = []
        for k in range(n):
            frames += [E.load(k % 8, 0x9000 + 0x100 * k), E.fma(C.ADD, 8 + k % 8, k % 8, k % 8),
                       E.store(8 + k % 8, 0x30000 + 0x100 * k)]
        return frames + [E.fence()]

    async def timeout_case(self, label, lost):
        g = self.g
        mon = OgvFaultMon(self.dut, self.probe, ["tmo_fault"])
        mon.start()
        self.watch.clear()
        if lost:
            self.env.mem.rd.lost.add(0xB000)
        else:
            self.env.mem.rd.latency = SLOW
            self.env.mem.rd.jitter = 0
        self.sb.model.expect_mcheck(C.C_AXI_TIMEOUT)
        await self.send([E.load(20, 0xB000, htag=0x7B0),        # MCHECK AXI_TIMEOUT
                         E.fma(C.ADD, 21, 20, 20, htag=0x7B1),   # FLUSHED
                         E.store(21, 0x20000, htag=0x7B2)])      # FLUSHED
        await self.drain()
        self.env.mem.rd.latency = self.cfg.rd_latency
        self.env.mem.rd.jitter = self.cfg.rd_jitter
        await self.cycles(SLOW)
        reps = mon.reports["tmo_fault"]
        self.check(len(reps) == 1, f"{label}: {len(reps)} timeout reports, expected 1")
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_AXI_TMO)
        self.check(cnt == 1, f"{label}: SAF_CNT(4) {cnt}, expected 1")
        self.check_not_written(0x20000, g.vreg_bytes, f"{label}: FLUSHED store")
        if lost:
            self.check(self.env.mem.rd.lost_seen == 1,
                       f"{label}: {self.env.mem.rd.lost_seen} lost bursts, expected 1")

    async def body(self):
        g = self.g
        nslots = g.nrd_out
        await self.program()
        await self.send([E.setvl(g.vlen // 32, 32, 1), E.fence()])
        await self.drain()
        # ---- 1. late response: CLRTRAP and go on
        await self.timeout_case("late response", lost=False)
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_AXI_TMO)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_AXI_TMO, 0)
        await self.send([E.clrtrap()] + self.stream(2 * nslots))
        await self.drain()
        await self.check_vrf_now("late response: after CLRTRAP and a stream")
        await self.send([E.setvl(g.vlen // 32, 32, 1)])
        # ---- 2. lost response: reset the block
        await self.timeout_case("lost response", lost=True)
        await self.reset_dut(cycles=4)
        self.env.mem.rd.lost.clear()
        self.sb.mem.data[:] = bytes(self.env.mem.mem)
        self.probe.last_progress = self.probe.cycle
        await self.check_vrf_now("lost response: reset state after the reset")
        await self.program()
        await self.send([E.setvl(g.vlen // 32, 32, 1)] + self.stream(2 * nslots))
        await self.drain()
        await self.check_vrf_now("lost response: after the reset and a stream")
