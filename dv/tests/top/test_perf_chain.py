"""Chaining distances across units, measured at the unit boundaries inside
ogv_top (no back-pressure, fixed memory latency), with every instruction's
response and the final register file checked against the reference model as
in every top-level test.

A monitor samples every core clock cycle: the FMA sequencers' step launches
(``fma_beat[p].valid``, the slots of the step's reads and its written slot),
the writers' write grants (``fma_wr[p]``, ``ld_wr``, ``div_wr``, ``misc_wr``:
``req && gnt``), the takes of the misc and convert pipe's shared VRF read port
(``sh_rd[SH_MISC]``), the store path's scoreboard read events (``sb_st``) and
the store completion report. Each case is one producer and one dependent
consumer of one register beat (VL = one beat of the format), repeated TRIALS
times after an idle drain; the figure is the largest distance seen:

- dependent FMA chain (FP32, FP64): launch of a step to the launch of the
  dependent step (issue chapter, Timing), 16 MACCs accumulating into one
  register, the distances of links 4 to 15;
- load to dependent FMA: the load's write grant of the beat (cycle W) to the
  launch of the FMA step that reads it;
- DIV to dependent FMA: the divide unit's write grant to that launch;
- MISC to dependent FMA (MVVV, CVT FP32 to FP32): the misc pipe's last take
  of the producing pass on the shared read port (its cycle 0, misc and
  convert pipe chapter, Latency) to that launch;
- FMA to store (FP32, FP64): the FMA's write grant W to the store's read
  event of the beat on ``sb_st``, and W to the store's completion report.

A bound is the unit chapter's figure where the chapter gives one (BOUNDS
names where it comes from); with two FMA pipes a dependent step of a
variable-latency producer (load, divide) may wait one more cycle for its
pipe's bank phase (issue chapter, step launch condition 2), which the bound
of those cases includes. A figure over its bound fails the test; figures
without a bound are printed."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import sig_val as _val
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

SH_MISC = 3  # shared VRF read-port client of the misc and convert pipe (VRF chapter)
TRIALS = 6
LINKS = 16

# Bounds in cycles, per configuration (None: printed only), from the chapters
# as named; "phase" adds the bank-phase wait with two FMA pipes.
BOUNDS = {
    # issue chapter, Timing: dependent FMA distance (launch to dependent
    # launch) FP32 6, FP64 7, measured in both configurations
    "fma_chain_fp32": ({0: 6, 1: 6}, False),
    "fma_chain_fp64": ({0: 7, 1: 7}, False),
    # load and divide writes reach a dependent FMA step through the written
    # flag; the write event registered at the issue unit's input adds one
    # cycle to the VRF path (architecture chapter, Timing between units):
    # launch two cycles after the write grant
    "load_fma": ({0: 2, 1: 2}, True),
    "div_fma": ({0: 2, 1: 2}, True),
    # misc and convert pipe chapter, Latency: an FMA step can launch in the
    # cycle the beat is at the head of the result queue, cycle 3 of a short
    # operation and 6 of a convert
    "misc_short_fma": ({0: 3, 1: 3}, True),
    "misc_cvt_fma": ({0: 6, 1: 6}, True),
    # load-store unit chapter, Store-data forwarding: an FP32 beat is taken
    # from fwd_early in W - 1 and an FP64 beat from fwd_final in W; the read
    # event comes one cycle after the take (architecture chapter, Timing
    # between units); completion two cycles after the beat is in the buffer
    "fma_store_evt_fp32": ({0: 0, 1: 0}, False),
    "fma_store_evt_fp64": ({0: 1, 1: 1}, False),
    "fma_store_cpl_fp32": ({0: 2, 1: 2}, False),
    "fma_store_cpl_fp64": ({0: 3, 1: 3}, False),
}


def _field(word, k, width):
    return (word >> (k * width)) & ((1 << width) - 1)


@pyuvm.test()
class TestPerfChain(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.units = cfg.units | {"FMA", "DIV", "MISC", "LOAD", "STORE"}

    # ---------------------------------------------------------------- monitor
    def clear_mon(self):
        self.launch = []     # (cycle, [slots read], written slot or None)
        self.writes = []     # (cycle, writer, slot)
        self.misc_take = []  # (cycle, slot)
        self.st_evt = []     # (cycle, slot)
        self.st_cpl = []     # cycles

    async def monitor(self):
        d = self.dut
        g = self.g
        beats = [d.fma_beat[p] for p in range(g.nfma)]
        sw = len(d.sh_rd[SH_MISC].slot)
        nrd = len(beats[0].rd_en)
        writers = [(f"fma{p}", d.fma_wr[p]) for p in range(g.nfma)]
        writers += [("load", d.ld_wr), ("div", d.div_wr), ("misc", d.misc_wr)]
        mrd = d.sh_rd[SH_MISC]
        sb_st = d.sb_st
        st_cpl = d.cpl_rpt[g.nfma + 1]  # CPL_ST: after the FMA pipes and the loads
        cyc = 0
        while True:
            await RisingEdge(d.clk)
            cyc += 1
            for b in beats:
                if _val(b.valid) == 1:
                    en = _val(b.rd_en) if _val(b.pass_b) != 1 else 0
                    slots = _val(b.rd_slot)
                    reads = [_field(slots, k, sw) for k in range(nrd) if en >> k & 1]
                    wr = _val(b.wr_slot) if _val(b.wr) == 1 else None
                    self.launch.append((cyc, reads, wr))
            for name, w in writers:
                if _val(w.req) == 1 and _val(w.gnt) == 1:
                    self.writes.append((cyc, name, _val(w.slot)))
            if _val(mrd.req) == 1 and _val(mrd.gnt) == 1:
                self.misc_take.append((cyc, _val(mrd.slot)))
            if _val(sb_st.evt_valid) == 1:
                self.st_evt.append((cyc, _val(sb_st.evt_slot)))
            if _val(st_cpl.valid) == 1:
                self.st_cpl.append(cyc)

    # ---------------------------------------------------------------- helpers
    def slot(self, reg):
        return reg * (self.g.vlen // (64 * self.g.nlanes))

    def first_read(self, slot, after):
        """Cycle of the first step launch at or after `after` that reads slot."""
        for c, reads, _ in self.launch:
            if c >= after and slot in reads:
                return c
        return None

    def first_write(self, writer, slot):
        for c, name, s in self.writes:
            if name.startswith(writer) and s == slot:
                return c
        return None

    async def setup_regs(self, rng, sew):
        """v1, v2 hold normal values of the format (also the divisor), v3 and
        v9 accumulators."""
        fmt = {32: C.FP32, 64: C.FP64}[sew]
        n = self.g.vlen // sew
        frames = [E.setvl(n, sew, 1)]
        for k, reg in enumerate((1, 2, 3, 9)):
            vals = [rand_fp(fmt, rng, p_special=0, p_sub=0) for _ in range(n)]
            self.set_memory(0x4000 + 0x100 * k, pack(vals, sew))
            frames.append(E.load(reg, 0x4000 + 0x100 * k, sew=sew))
        await self.send(frames + [E.fence()])
        await self.drain()

    async def run_case(self, frames):
        self.clear_mon()
        await self.send(frames)
        await self.drain()

    def record(self, name, values):
        """Keep the distances of one case (None: an event not seen)."""
        self.dist.setdefault(name, []).extend(values)

    # ---------------------------------------------------------------- cases
    async def fma_chain(self, fmt):
        sew = C.FMT_WIDTH[fmt]
        vl = self.g.beat_bytes * 8 // sew
        await self.send([E.setvl(vl, sew, 1)])
        await self.run_case([E.fma(C.MACC, 9, 1, 2, fmt=fmt) for _ in range(LINKS)])
        s9 = self.slot(9)
        steps = [c for c, reads, wr in self.launch if wr == s9]
        if not self.check(len(steps) == LINKS, f"{C.FMT_NAMES[fmt]} chain: {len(steps)} "
                                               f"launches writing v9 for {LINKS} links"):
            return
        first = LINKS // 4
        self.record(f"fma_chain_{C.FMT_NAMES[fmt].lower()}",
                    [b - a for a, b in zip(steps[first:], steps[first + 1:])])

    async def load_fma(self, rng, k):
        vl = self.g.beat_bytes // 4
        addr = 0x8000 + 0x100 * k
        self.set_memory(addr, pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0)
                                    for _ in range(vl)], 32))
        await self.run_case([E.setvl(vl, 32, 1), E.load(4, addr), E.fma(C.MACC, 3, 2, 4)])
        w = self.first_write("load", self.slot(4))
        launch = self.first_read(self.slot(4), w or 0)
        self.record("load_fma", [None if w is None or launch is None else launch - w])

    async def div_fma(self):
        vl = self.g.beat_bytes // 4
        await self.run_case([E.setvl(vl, 32, 1), E.div(C.DIV, 5, 2, 1),
                             E.fma(C.MACC, 3, 2, 5)])
        w = self.first_write("div", self.slot(5))
        launch = self.first_read(self.slot(5), w or 0)
        self.record("div_fma", [None if w is None or launch is None else launch - w])

    async def misc_fma(self, kind):
        vl = self.g.beat_bytes // 4
        if kind == "short":
            prod = E.misc(C.MVVV, 6, 0, 1)
        else:
            prod = E.misc(C.CVT, 6, 0, 1, stype=C.T_FP32, dtype=C.T_FP32)
        await self.run_case([E.setvl(vl, 32, 1), prod, E.fma(C.MACC, 3, 2, 6)])
        takes = [c for c, s in self.misc_take if s == self.slot(1)]
        t0 = takes[-1] if takes else None
        launch = self.first_read(self.slot(6), t0 or 0)
        self.record(f"misc_{kind}_fma", [None if t0 is None or launch is None
                                         else launch - t0])
        w = self.first_write("misc", self.slot(6))
        if w is not None and launch is not None:
            self.record(f"misc_{kind}_write_to_fma", [launch - w])

    async def fma_store(self, fmt, k):
        sew = C.FMT_WIDTH[fmt]
        vl = self.g.beat_bytes * 8 // sew
        await self.run_case([E.setvl(vl, sew, 1), E.fma(C.MACC, 7, 1, 2, fmt=fmt),
                             E.store(7, 0x10000 + 0x100 * k, sew=sew)])
        s7 = self.slot(7)
        w = self.first_write("fma", s7)
        evt = [c for c, s in self.st_evt if s == s7]
        name = C.FMT_NAMES[fmt].lower()
        self.record(f"fma_store_evt_{name}", [None if w is None or not evt else evt[0] - w])
        self.record(f"fma_store_cpl_{name}",
                    [None if w is None or not self.st_cpl else self.st_cpl[0] - w])

    # ---------------------------------------------------------------- body
    async def body(self):
        rng = self.cfg.rng("chain")
        self.dist = {}
        self.clear_mon()
        cocotb.start_soon(self.monitor())
        for fmt in (C.FP32, C.FP64):
            await self.setup_regs(rng, C.FMT_WIDTH[fmt])
            await self.fma_chain(fmt)
            for k in range(TRIALS):
                await self.fma_store(fmt, k)
        await self.setup_regs(rng, 32)
        for k in range(TRIALS):
            await self.load_fma(rng, k)
            await self.div_fma()
            await self.misc_fma("short")
            await self.misc_fma("cvt")
        self.report()

    def report(self):
        cfg = self.cfg.config_id
        phase = 1 if self.g.nfma > 1 else 0
        for name, vals in sorted(self.dist.items()):
            seen = [v for v in vals if v is not None]
            missing = len(vals) - len(seen)
            if not self.check(not missing and seen, f"{name}: {missing} of {len(vals)} "
                                                    f"distances not measured"):
                continue
            lo, hi = min(seen), max(seen)
            self.logger.info(f"CHAIN {name}: {lo}..{hi} cycles over {len(seen)} "
                             f"(values {sorted(set(seen))})")
            bound, with_phase = BOUNDS.get(name, ({}, False))
            if cfg in bound:
                limit = bound[cfg] + (phase if with_phase else 0)
                self.perf_check(f"chain_{name}_cycles", hi, f"<= {limit}", hi <= limit)
            else:
                self.perf.append((f"chain_{name}_cycles", hi, "none (printed)", True))
