"""Write-port back-pressure on an overlapped DIV-class stream, and a flush
while the divide unit's write is held (divide and square root chapter,
Overlapped schedule: back-pressure of the writeback port holds B_WR, the
lanes and the operand buffer fill behind it; Flush: a write request held in
the flush cycle is dropped; writeback chapter, Bounded wait).

Each case: an LMUL-8 load into v8 whose last bus beat returns SLVERR (its
read latency swept from 20 to 230 cycles), then an LMUL-8 FP32 DIV and SQRT
into v24 back to back, then 48 LMUL-4 FP32 vector-scalar MACCs alternating
between the accumulators v0 and v4, which keep the FMA pipes writing both
VRF banks in every cycle (main configuration) while the divide unit writes.
The load traps: the divisions and MACCs complete FLUSHED and leave no trace;
after CLRTRAP the same stream runs again and completes correctly. The
divide writer's request and grant on the writeback network
(``u_wb.wr_req``, ``wr_gnt``) and the commit broadcast's ``ctl.flush`` are
sampled every cycle: every divide write must be granted within the
writeback chapter's bound (20 refused cycles in a row); in the main
configuration the divide writer must be refused at least WB_WAIT_LIMIT (4)
cycles in a row (its write held by back-pressure), and at least one flush
must find a divide write request refused (the flush in the write-stalled
phase). The safety-monitor configuration (one FMA pipe) checks the bound and
the values only. Values, flags and the register file are checked against
the reference model."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_stim import group_bytes, group_operands
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

WAIT_LIMIT = 4  # WB_WAIT_LIMIT of the writeback chapter
BOUND = 20  # ogv_pkg::WB_WAIT_BOUND, the divide unit's write wait bound
N_MACC = 48
LATENCIES = list(range(20, 231, 6))
SRC_A, SRC_B, LOADSRC, OUT = 0x4000, 0x5000, 0x8000, 0x20000


@pyuvm.test()
class TestDivStreamWb(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.cmd_gap = 0.0
        cfg.rd_jitter = 0

    async def watch(self):
        wb = self.dut.u_wb
        ctl = self.dut.ctl
        idx = self.g.nfma + 1  # writer list: FMA pipes, load data, divide unit, misc
        run = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            req = (int(wb.wr_req.value) >> idx) & 1
            gnt = (int(wb.wr_gnt.value) >> idx) & 1
            if int(ctl.flush.value):
                self.flushes += 1
                if req and not gnt:
                    self.flush_refused += 1
            if req and not gnt:
                run += 1
                self.max_run = max(self.max_run, run)
            else:
                run = 0
            if req and gnt:
                self.writes += 1

    async def body(self):
        rng = self.cfg.rng("div_stream_wb")
        g = self.g
        beats = 8 * g.vreg_bytes // g.beat_bytes
        vl8, vl4 = 8 * g.vlen // 32, 4 * g.vlen // 32
        a, b = group_operands(g, C.FP32, ["iter"] * beats, rng)
        self.set_memory(SRC_A, group_bytes(a, C.FP32))
        self.set_memory(SRC_B, group_bytes(b, C.FP32))
        self.set_memory(LOADSRC, pack(rand_elems(C.FP32, vl8, rng), 32))
        self.set_read_error(LOADSRC + 8 * g.vreg_bytes - g.beat_bytes, C.RESP_SLVERR)
        self.flushes = self.flush_refused = self.max_run = self.writes = 0
        watcher = cocotb.start_soon(self.watch())
        out = OUT
        half = 0x3F000000  # 0.5
        for n, lat in enumerate(LATENCIES):
            await self.send([E.setvl(vl8, 32, 8), E.load(16, SRC_B), E.load(24, SRC_A),
                             E.fence()])
            await self.drain()
            self.env.mem.rd.latency = lat
            stream = [E.setvl(vl8, 32, 8),
                      E.div(C.DIV, 24, 24, 16, rm=rng.randrange(5)),
                      E.div(C.SQRT, 24, 0, 16, rm=rng.randrange(5)),
                      E.setvl(vl4, 32, 4)]
            stream += [E.fma(C.MACC, 4 * (i % 2), 0, 16, scalar=half) for i in range(N_MACC)]
            frames = [E.setvl(vl8, 32, 8), E.load(8, LOADSRC, htag=0x300 + n)]  # TRAP
            frames += stream + [E.clrtrap()] + stream
            frames += [E.setvl(vl8, 32, 8), E.store(24, out), E.store(0, out + 0x400),
                       E.fence()]
            out += 0x800
            if out > 0x3C000:
                out = OUT
            await self.send(frames)
            await self.drain()
            self.env.mem.rd.latency = self.cfg.rd_latency
        watcher.cancel()
        self.logger.info(f"divide writes {self.writes}, longest refused run {self.max_run} "
                         f"cycles (bound {BOUND}); flushes {self.flushes}, with a divide write "
                         f"refused {self.flush_refused}")
        self.check(self.max_run <= BOUND,
                   f"divide write refused {self.max_run} cycles in a row, bound {BOUND}")
        self.check(self.writes >= len(LATENCIES) * 2 * beats,
                   f"{self.writes} divide writes, at least {len(LATENCIES) * 2 * beats} "
                   f"expected (the streams run after CLRTRAP)")
        if self.cfg.config_id == 0:
            self.check(self.max_run >= WAIT_LIMIT,
                       f"longest divide write wait {self.max_run} cycles: the write was "
                       f"never held by back-pressure")
            self.check(self.flush_refused > 0,
                       "no flush found a divide write request refused")
