"""Bounded wait of the divide and misc writers: LMUL-8 FP32 vector-scalar
MACCs alternating between two accumulator groups keep both FMA pipes writing
both VRF banks every cycle (main configuration) while a divide and a MISC
command write another group. Each round is an LMUL-8 DIV into group 24
followed by 24 MACCs (the DIV is the oldest instruction, so a completion
queue of MACCs behind it keeps the pipes busy while its first beats are
written), then 4 MACCs, an LMUL-8 MVVV of group 16 into group 24 and 20
MACCs (the MACCs ahead of it already write both banks every cycle when its
first beats are ready, those behind it keep them busy). Every divide and
misc write must be granted within the writeback chapter's bound,
WB_WAIT_LIMIT + WB_HOLD_DRAIN + (arbitrated writers - 1) = 4 + 14 + 2 = 20
refused cycles in a row; the quotients, the moved values and the
accumulators are checked by the responses and the end-of-test register dump
against the model. In the main configuration the test also checks that each
of the two writers was refused at least WB_WAIT_LIMIT cycles in a row (the
bank hold was raised for it); in the safety-monitor configuration (one pipe,
banks written on alternate cycles) only the bound is checked. Observes the
flat writer request and grant vectors inside ogv_wb."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

WAIT_LIMIT = 4  # WB_WAIT_LIMIT of the writeback chapter
HOLD_DRAIN = 14  # WB_HOLD_DRAIN: longest FMA launch-to-write distance (diagnosed 16-bit)
N_ARB = 3  # arbitrated writers: load data, divide unit, misc pipe (WB_NARB)
BOUND = WAIT_LIMIT + HOLD_DRAIN + N_ARB - 1
N_ROUNDS = 2  # one DIV, one MVVV, then N_MACC MACCs
N_MACC = 24
N_LEAD = 4  # MACCs ahead of the MVVV


@pyuvm.test()
class TestWbWaitDivMisc(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def watch(self, stats):
        wb = self.dut.u_wb
        # writer list: FMA pipes, then load data, divide unit, misc pipe
        index = {"div": self.g.nfma + 1, "misc": self.g.nfma + 2}
        run = {k: 0 for k in index}
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            req_v = int(wb.wr_req.value)
            gnt_v = int(wb.wr_gnt.value)
            for k, i in index.items():
                req = (req_v >> i) & 1
                gnt = (gnt_v >> i) & 1
                if req and not gnt:
                    run[k] += 1
                    stats[k]["max"] = max(stats[k]["max"], run[k])
                else:
                    run[k] = 0
                if req and gnt:
                    stats[k]["writes"] += 1

    async def body(self):
        rng = self.cfg.rng("wbwaitdm")
        g = self.g
        vl = 8 * g.vlen // 32
        src = 0x1000
        self.set_memory(src, pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0)
                                   for _ in range(vl)], 32))
        a = 0x3F000000  # 0.5
        await self.send([E.setvl(vl, 32, 8), E.load(16, src)])
        await self.drain()
        stats = {k: {"max": 0, "writes": 0} for k in ("div", "misc")}
        watcher = cocotb.start_soon(self.watch(stats))
        frames = []
        macc = [E.fma(C.MACC, 8 * (i % 2), 0, 16, scalar=a) for i in range(N_MACC)]
        for _ in range(N_ROUNDS):
            # the divide is the oldest: the MACCs behind it fill the pipes
            # while its first beats are written
            frames += [E.div(C.DIV, 24, 16, 16, scalar=a)] + macc
            # the MVVV follows a few MACCs, so their writes already take both
            # banks every cycle when its first beats are ready
            frames += macc[:N_LEAD] + [E.misc(C.MVVV, 24, 0, 16)] + macc[N_LEAD:]
        await self.send(frames)
        await self.drain()
        watcher.kill()
        beats = N_ROUNDS * 8 * (g.vreg_bytes // g.beat_bytes)
        for k in ("div", "misc"):
            self.logger.info(f"{k} writes under saturated FMA pipes: {stats[k]['writes']} "
                             f"beats, longest wait {stats[k]['max']} cycles (bound {BOUND})")
            self.check(stats[k]["writes"] >= beats,
                       f"{stats[k]['writes']} {k} beats written, {beats} expected")
            self.check(stats[k]["max"] <= BOUND,
                       f"{k} write refused {stats[k]['max']} cycles in a row, bound {BOUND}")
            if self.cfg.config_id == 0:
                self.check(stats[k]["max"] >= WAIT_LIMIT,
                           f"longest {k} wait {stats[k]['max']} cycles: the bank hold was "
                           f"not exercised for it")
