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
times after an idle drain:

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

Each figure is the largest distance seen (it fails above its bound); where
the chapter's figure must be reached, the smallest distance seen must not
exceed it. The bounds are the unit chapters' figures (BOUNDS names the
chapter and section of each); with two FMA pipes the bound adds the cycles
the bank phase can cost a step that waits for a load, divide or misc
result (issue chapter, step launch condition 2), and the load and divide
trials alternate the consumer's push cycle so that both phases occur. The
safety-monitor configuration (one pipe, no phase) is held to the figures
themselves."""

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

# Bounds in cycles: name -> (the chapter's figure, the extra cycles the
# bank phase may add with two FMA pipes, whether the figure itself must be
# reached in some trial). With two pipes an FMA step of bank k starts only
# in every other cycle (issue chapter, step launch condition 2), and the
# pipe of a step waiting for a load, divide or misc result is chosen before
# that result's cycle is known.
BOUNDS = {
    # issue chapter, Timing: dependent FMA distance (launch to dependent
    # launch) FP32 6, FP64 7, measured in both configurations
    "fma_chain_fp32": (6, 0, True),
    "fma_chain_fp64": (7, 0, True),
    # issue chapter, Chaining with registered write events: a reader
    # through the VRF of a beat written in W reads it in W + 2 at the
    # earliest (load data and divide results to a dependent FMA step);
    # the phase may add one cycle (the written flag stays set); the trials
    # alternate the consumer's push cycle so that both phases occur
    "load_fma": (2, 1, True),
    "div_fma": (2, 1, True),
    # misc and convert pipe chapter, Latency: grant of the last read to the
    # FMA step launch on the forwarded beat, 3 short, 6 convert (the beat
    # is pending at the head of the result queue in that cycle only when
    # its write is granted at once). A step whose phase misses that cycle
    # reads the written beat through the VRF (issue chapter, Chaining with
    # registered write events): write grant in 3 (6), read from 5 (8),
    # which has the same parity as 3 (6), so the step launches in 6 (9)
    "misc_short_fma": (3, 3, False),
    "misc_cvt_fma": (6, 3, False),
    # load-store unit chapter, Store-data forwarding: an FP32 beat is on
    # fwd_early in W - 1 and an FP64 beat on fwd_final in W, taken from the
    # bus, with the read event in the cycle after the take (Data reader);
    # the store completes in W + 2 (FP64: W + 3)
    "fma_store_evt_fp32": (0, 0, True),
    "fma_store_evt_fp64": (1, 0, True),
    "fma_store_cpl_fp32": (2, 0, True),
    "fma_store_cpl_fp64": (3, 0, True),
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

    async def run_case(self, frames, more=(), gap=0):
        """Send frames, then after gap idle cycles the frames of more."""
        self.clear_mon()
        await self.send(frames)
        if more:
            await self.cycles(gap)
            await self.send(list(more))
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
        await self.run_case([E.setvl(vl, 32, 1), E.load(4, addr)], [E.fma(C.MACC, 3, 2, 4)],
                            gap=k % 2)
        w = self.first_write("load", self.slot(4))
        launch = self.first_read(self.slot(4), w or 0)
        self.record("load_fma", [None if w is None or launch is None else launch - w])

    async def div_fma(self, k):
        vl = self.g.beat_bytes // 4
        await self.run_case([E.setvl(vl, 32, 1), E.div(C.DIV, 5, 2, 1)],
                            [E.fma(C.MACC, 3, 2, 5)], gap=k % 2)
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
            await self.div_fma(k)
            await self.misc_fma("short")
            await self.misc_fma("cvt")
        self.report()

    def report(self):
        phase = self.g.nfma > 1
        for name, vals in sorted(self.dist.items()):
            seen = [v for v in vals if v is not None]
            missing = len(vals) - len(seen)
            if not self.check(not missing and seen, f"{name}: {missing} of {len(vals)} "
                                                    f"distances not measured"):
                continue
            lo, hi = min(seen), max(seen)
            self.logger.info(f"CHAIN {name}: {lo}..{hi} cycles over {len(seen)} "
                             f"(values {sorted(set(seen))})")
            if name not in BOUNDS:
                self.perf.append((f"chain_{name}_cycles_max", hi, "none (printed)", True))
                continue
            figure, extra, reach = BOUNDS[name]
            limit = figure + (extra if phase else 0)
            self.perf_check(f"chain_{name}_cycles_max", hi, f"<= {limit}", hi <= limit)
            if reach:
                self.perf_check(f"chain_{name}_cycles_min", lo, f"<= {figure}", lo <= figure)
            else:
                self.perf.append((f"chain_{name}_cycles_min", lo, "none (printed)", True))
