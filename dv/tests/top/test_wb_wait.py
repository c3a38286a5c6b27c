"""Bounded wait of the load writer: LMUL-8 vector-scalar MACCs alternating
between two accumulator groups keep both FMA pipes writing both VRF banks
every cycle (main configuration) while a load of another group lands. The
load is the oldest instruction, so up to a completion queue of MACCs behind
it (16 beats each) keeps the pipes busy; without the writeback network's
bank hold its write would wait until they drain. Every load write must be
granted within the writeback chapter's bound, WB_WAIT_LIMIT + WB_HOLD_DRAIN
+ (arbitrated writers - 1) = 4 + 14 + 2 = 20 refused cycles (load data, the
divide unit and the misc pipe are the arbitrated writers; no divide or MISC
command runs here); the loaded and
accumulated values are checked by the end-of-test register dump against the
model. The test also checks that a load was refused at least WB_WAIT_LIMIT
cycles in a row (the bank hold was exercised); in the safety-monitor
configuration (one pipe, banks written on alternate cycles) that is not
expected and only the bound is checked. Observes the flat writer request and
grant vectors inside ogv_wb."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

WAIT_LIMIT = 4  # WB_WAIT_LIMIT of the writeback chapter
HOLD_DRAIN = 14  # WB_HOLD_DRAIN: longest FMA launch-to-write distance (diagnosed 16-bit)
N_ARB = 3  # arbitrated writers: load data, divide unit, misc pipe (WB_NARB)
BOUND = WAIT_LIMIT + HOLD_DRAIN + N_ARB - 1
N_ROUNDS = 4  # one load, then N_MACC MACCs
N_MACC = 24


@pyuvm.test()
class TestWbWait(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def watch(self, stats):
        wb = self.dut.u_wb
        ld = self.g.nfma  # the load writer follows the FMA pipes in the writer list
        run = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            req = (int(wb.wr_req.value) >> ld) & 1
            gnt = (int(wb.wr_gnt.value) >> ld) & 1
            if req and not gnt:
                run += 1
                stats["max"] = max(stats["max"], run)
            else:
                run = 0
            if req and gnt:
                stats["writes"] += 1

    async def body(self):
        vl = 8 * self.g.vlen // 32
        a = 0x3F000000  # 0.5
        await self.send([E.setvl(vl, 32, 8), E.load(16, 0x1000)])
        await self.drain()
        stats = {"max": 0, "writes": 0}
        watcher = cocotb.start_soon(self.watch(stats))
        frames = []
        loads = 0
        for k in range(N_ROUNDS):
            frames.append(E.load(24, 0x8000 + 0x800 * k))
            loads += 1
            frames += [E.fma(C.MACC, 8 * (i % 2), 0, 16, scalar=a) for i in range(N_MACC)]
        await self.send(frames)
        await self.drain()
        watcher.kill()
        self.logger.info(f"load writes under saturated FMA pipes: {stats['writes']} beats, "
                         f"longest wait {stats['max']} cycles (bound {BOUND})")
        beats = loads * 8 * (self.g.vreg_bytes // self.g.beat_bytes)
        self.check(stats["writes"] >= beats,
                   f"{stats['writes']} load beats written, {beats} expected")
        self.check(stats["max"] <= BOUND,
                   f"load write refused {stats['max']} cycles in a row, bound {BOUND}")
        if self.cfg.config_id == 0:
            self.check(stats["max"] >= WAIT_LIMIT,
                       f"longest load wait {stats['max']} cycles: the bank hold was not exercised")
