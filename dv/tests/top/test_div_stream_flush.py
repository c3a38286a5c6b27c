"""Flush and trap rollback in the middle of an overlapped DIV-class stream
(divide and square root chapter, Flush; the programming model's trap rules;
commit chapter, history buffer).

Older trap, swept in time: an LMUL-8 load into v24 whose last bus beat
returns SLVERR traps while two younger LMUL-8 DIV-class instructions (a DIV
and a SQRT into v0, every beat iterating, or early-exit beats among them)
run back to back in the divide unit, and a younger FMA into v0 waits behind
them. The load's read latency is set per case, from a few cycles to past the
end of the stream, so that the flush meets the stream at every point: the
first beat's operand read and preparation, an iteration with the next beat
prepared, a beat's write with the next one iterating, the second
instruction's start and its last beat. The three younger instructions
complete FLUSHED; after CLRTRAP v0 and v24 hold the values they had before
the load (the divide unit's writes before the flush are restored from the
history buffer), and a DIV into v0 and a SQRT into v24, run again, complete
correctly (the unit was left idle and consistent).

Trap inside the stream: three back-to-back LMUL-8 divisions with DZ
enabled, the second of which divides by zero in a chosen beat; the second
reports TRAP with the lowest element and its destination is restored, the
third (already started behind it) and a younger FMA complete FLUSHED with no
trace, and the second and third run again after CLRTRAP with the trap disabled.

Every response is checked in order, every destination group is stored and
compared with the reference model after each case, and the end-of-test
register dump is compared as well. Where the flush met the stream is shown
by the divide unit's writes (its request and grant on the writeback
network, ``u_wb.wr_req`` and ``wr_gnt``) in each sweep case: of its 32
destination beats (both instructions run again after CLRTRAP), the beats
written before the flush. The sweep must meet the stream with no beat
written, with some of the first instruction's beats written, with some of
the second's, and after the whole stream was written."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_stim import ELEM_W, elems_per_beat, group_bytes, group_operands
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

FMTS = (C.FP32, C.FP64, C.FP16, C.BF16)
# read latency of the trapping load per case (cycles from its AR), and the
# stream's format: FP64 first (its first write comes latest), then in turn
LATENCIES = [1, 2] + list(range(4, 300, 14)) + [340, 420, 520, 700, 900, 1300, 1800, 2500]
CASE_FMTS = [C.FP64, C.FP64] + [FMTS[n % len(FMTS)] for n in range(len(LATENCIES) - 2)]
SRC_A, SRC_B, OLD0, OLD24, LOADSRC, OUT = 0x4000, 0x5000, 0x6000, 0x7000, 0x8000, 0x20000


@pyuvm.test()
class TestDivStreamFlush(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.cmd_gap = 0.0
        cfg.rd_jitter = 0

    def fresh_old(self, rng, fmt, frames):
        """New old values of the destination groups v0 and v24."""
        sew = ELEM_W[fmt]
        vl = 8 * self.g.vlen // sew
        for reg, addr in ((0, OLD0), (24, OLD24)):
            self.set_memory(addr, pack(rand_elems(fmt, vl, rng), sew))
            frames.append(E.load(reg, addr, sew=sew))

    def sources(self, rng, fmt, classes):
        a, b = group_operands(self.g, fmt, classes, rng)
        self.set_memory(SRC_A, group_bytes(a, fmt))
        self.set_memory(SRC_B, group_bytes(b, fmt))
        return a

    async def count_writes(self):
        """Count the divide unit's granted writes (writer list: FMA pipes,
        load data, divide unit, misc pipe)."""
        wb = self.dut.u_wb
        idx = self.g.nfma + 1
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if (int(wb.wr_req.value) >> idx) & (int(wb.wr_gnt.value) >> idx) & 1:
                self.div_writes += 1

    async def body(self):
        self.rng = self.cfg.rng("div_stream_flush")
        self.out = OUT
        self.div_writes = 0
        watcher = cocotb.start_soon(self.count_writes())
        await self.older_trap_sweep()
        watcher.cancel()
        await self.trap_in_stream()

    def store_dests(self, sew, frames):
        for reg in (0, 24):
            frames.append(E.store(reg, self.out, sew=sew))
            self.out += 8 * self.g.vreg_bytes
        if self.out > 0x3C000:
            self.out = OUT

    async def older_trap_sweep(self):
        rng, g = self.rng, self.g
        beats = 8 * g.vreg_bytes // g.beat_bytes
        grp = 8 * g.vreg_bytes
        # the trapping load fills group v24; its last bus beat returns SLVERR
        self.set_read_error(LOADSRC + grp - g.beat_bytes, C.RESP_SLVERR)
        before_flush = []
        for n, (lat, fmt) in enumerate(zip(LATENCIES, CASE_FMTS)):
            sew = ELEM_W[fmt]
            vl = 8 * g.vlen // sew
            classes = ["iter"] * beats if n % 3 else \
                [rng.choice(("iter", "iter", "special")) for _ in range(beats)]
            self.sources(rng, fmt, classes)
            self.set_memory(LOADSRC, pack(rand_elems(fmt, vl, rng), sew))
            frames = [E.setvl(vl, sew, 8), E.load(8, SRC_A, sew=sew),
                      E.load(16, SRC_B, sew=sew)]
            self.fresh_old(rng, fmt, frames)
            frames.append(E.fence())
            await self.send(frames)
            await self.drain()
            self.env.mem.rd.latency = lat
            w0 = self.div_writes
            div = E.div(C.DIV, 0, 8, 16, fmt=fmt, rm=rng.randrange(5))
            sqrt = E.div(C.SQRT, 24, 0, 16, fmt=fmt, rm=rng.randrange(5))
            frames = [E.load(24, LOADSRC, sew=sew, htag=0x100 + n),   # TRAP (SLVERR)
                      div,                                            # FLUSHED
                      E.div(C.SQRT, 0, 0, 16, fmt=fmt),               # FLUSHED
                      E.fma(C.ADD, 0, 8, 16, fmt=fmt),                # FLUSHED
                      E.clrtrap()]
            self.store_dests(sew, frames)         # the values before the load
            frames += [div, sqrt]                 # again, now OK
            self.store_dests(sew, frames)
            frames.append(E.fence())
            await self.send(frames)
            await self.drain()
            self.env.mem.rd.latency = self.cfg.rd_latency
            before_flush.append(self.div_writes - w0 - 2 * beats)
        self.logger.info(f"divide beats written before the flush, per read latency: "
                         f"{list(zip(LATENCIES, before_flush))}")
        for lo, hi, what in ((0, 0, "no beat written"),
                             (1, beats - 1, "part of the first instruction written"),
                             (beats, 2 * beats - 1, "part of the second instruction written"),
                             (2 * beats, 2 * beats, "the whole stream written")):
            self.check(any(lo <= n <= hi for n in before_flush),
                       f"no sweep case met the stream with {what} ({before_flush})")

    async def trap_in_stream(self):
        rng, g = self.rng, self.g
        beats = 8 * g.vreg_bytes // g.beat_bytes
        for n, fmt in enumerate(FMTS):
            sew = ELEM_W[fmt]
            vl = 8 * g.vlen // sew
            a = self.sources(rng, fmt, ["iter"] * beats)
            # the second division's divisor group: a zero in one beat
            epb = elems_per_beat(g, fmt)
            beat = (0, beats // 2, beats - 1, rng.randrange(beats))[n]
            a2 = list(a)
            a2[beat * epb + rng.randrange(epb)] = 0
            self.set_memory(SRC_A + 0x800, group_bytes(a2, fmt))
            frames = [E.setvl(vl, sew, 8), E.load(8, SRC_A, sew=sew),
                      E.load(16, SRC_B, sew=sew)]
            self.fresh_old(rng, fmt, frames)
            frames += [E.fence()]
            await self.send(frames)
            await self.drain()
            # the second division divides in place by the group with the zero
            frames = [E.load(24, SRC_A + 0x800, sew=sew), E.settrap(C.DZ),
                      E.div(C.DIV, 0, 8, 16, fmt=fmt),                # OK
                      E.div(C.DIV, 24, 24, 16, fmt=fmt, htag=0x200 + n),  # TRAP DZ, restored
                      E.div(C.SQRT, 0, 0, 16, fmt=fmt),               # FLUSHED
                      E.fma(C.ADD, 0, 8, 16, fmt=fmt),                # FLUSHED
                      E.clrtrap(), E.settrap(0)]
            self.store_dests(sew, frames)
            frames += [E.div(C.DIV, 24, 24, 16, fmt=fmt), E.div(C.SQRT, 0, 0, 16, fmt=fmt)]
            self.store_dests(sew, frames)
            frames.append(E.fence())
            await self.send(frames)
            await self.drain()
