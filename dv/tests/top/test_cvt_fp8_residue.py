"""Residue checks on the converters' FP8 path at the top level (misc and
convert pipe chapter, FP8 conversions, Residue checking and Injection;
registers chapter, SAF_INJECT and residue block codes; safety manager
chapter).

A correct FP8 conversion stream reports nothing: every direction and
format pair on random sources (SAT 0 and 1), with no report (SAF_SYND and
SAF_CNT(0) zero).

Per case (block 7, the rounder's checker, which checks every conversion
with an FP destination; SUB the converter slot; a random lane): TARGET 0,
PIPE 3 arms one flip in that lane's converter, and the one FP8 conversion
sent after it (a whole LMUL 1 source group, so that its first pass
converts an active element in every lane and slot) completes MCHECK with
cause RESIDUE, no flags, element 0; the younger load is FLUSHED until
CLRTRAP. The safety manager records exactly one report: SAF_SYND bit 0,
fault level 2 on ``fault_level_o`` and SAF_LEVEL, SAF_FIRST (VALID, SRC 0,
PIPE 3, LANE, BLOCK 7, SUB as armed), SAF_CNT(0) = 1, SAF_RCNT(7) = 1 and no
other block counter, IRQ_STATUS.FAULT and ``irq_fault_o``; and the fault
outputs follow the first pass's read grant within the latency the
requirement allows (8 cycles from the comparison).

Injection against a flush: an LMUL 4 FMA (inf x 0 with the NV trap
enabled) traps, and a younger narrowing FP32-to-E4M3 conversion sent j
cycles after it is FLUSHED; the rounder's checker is armed. The report is
counted exactly once: either the conversion reached the converter (one
report, SAF_CNT(0) = 1), or it never did, the flip stays armed, and the
next FP8 conversion after CLRTRAP takes it (MCHECK RESIDUE, one report).
The sweep must contain a case whose check falls within one cycle of the
flush cycle."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env import ogv_cvt8_values as CV8
from env.ogv_cvt8_sweep import NARROW, WIDEN, cvt8_frame, dst_regs, widths
from env.ogv_fault_mon import sig_val as _val
from env.ogv_residue_base import OgvResidueTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
PIPE_CVT = 3  # SAF_INJECT.PIPE of the divide and convert units
BLK_CVT = 7  # residue block of the converter's rounder checker
SH_MISC = 3  # shared VRF read port client of the misc and convert pipe (VRF chapter)
CVT_IN = 2  # cycle of the converter input after the read grant (misc chapter, Latency)
CMP_AFTER_IN = 3  # the rounder's comparison after the converter input (Residue checking)
INF32, ZERO32, ONE32 = 0x7F800000, 0, 0x3F800000
VS2, VD = 16, 8
REWRITE = 0x20000  # data that overwrite a machine-checked destination
NAMES = {0: "FP8", C.T_FP32: "FP32", C.T_FP16: "FP16", C.T_BF16: "BF16"}
F8 = ["E4M3", "E5M2"]
# (SUB, stype, dtype, F8A, SAT)
CASES = [
    (0, C.T_FP32, 0, 0, 0), (1, C.T_FP32, 0, 1, 1), (0, C.T_FP16, 0, 1, 0),
    (1, C.T_BF16, 0, 0, 1), (0, 0, C.T_FP32, 1, 0), (1, 0, C.T_FP16, 0, 0),
    (0, 0, C.T_BF16, 1, 0),
]


@pyuvm.test()
class TestCvtFp8Residue(OgvResidueTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def monitor(self):
        """Cycles of residue reports, flushes, granted SH_MISC reads (while
        watched) and the fault outputs after the first watched grant."""
        d = self.dut
        rep = d.u_safety.res_any
        flush = d.ctl.flush
        rd = d.sh_rd[SH_MISC]
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            if _val(rep) == 1:
                self.reports.append(c)
            if _val(flush) == 1:
                self.flushes.append(c)
            if self.watch and _val(rd.req) == 1 and _val(rd.gnt) == 1:
                self.grants.append(c)
            if self.grants and self.t_lvl is None and _val(d.fault_level_o) >= 2:
                self.t_lvl = c
            if self.grants and self.t_irq is None and _val(d.irq_fault_o) == 1:
                self.t_irq = c

    def reset_marks(self):
        self.reports, self.flushes, self.grants = [], [], []
        self.watch = False
        self.t_lvl = self.t_irq = None

    def check_latency(self, label):
        if not self.grants or self.t_lvl is None or self.t_irq is None:
            self.fail(f"{label}: SH_MISC grant / level / interrupt not seen "
                      f"({self.grants[:1]}, {self.t_lvl}, {self.t_irq})")
            return
        chk = self.grants[0] + CVT_IN + CMP_AFTER_IN
        lvl, irq = self.t_lvl - chk, self.t_irq - chk
        self.logger.info(f"FAULT LATENCY {label}: first pass read granted at cycle "
                         f"{self.grants[0]}, compared in {chk}; fault_level_o +{lvl}, "
                         f"irq_fault_o +{irq} cycles (limit {LIMIT})")
        self.perf_check(f"{label} checker to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} checker to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    def load_source(self, rng, st, fmt8, addr):
        """A whole LMUL 1 source group of random elements at addr; frames
        that set VL and load it into VS2."""
        sw = widths(st, 0 if st else 1)[0]
        n = self.g.vlen // sw
        vals = [rng.getrandbits(8) if st == 0 else CV8.random_narrow_source(st, rng)
                for _ in range(n)]
        self.set_memory(addr, pack(vals, sw))
        return [E.setvl_any(n, sw, 1), E.seg_load(VS2, addr, sew=sw)]

    def rewrite_dst(self, st, dt):
        """Frames that overwrite the (unspecified) destination group of a
        machine-checked LMUL 1 conversion with loaded data."""
        dw = widths(st, dt)[1]
        regs = dst_regs(st, dt, 1)
        return [E.setvl_any(regs * self.g.vlen // dw, dw, regs),
                E.seg_load(VD, REWRITE, sew=dw)]

    async def clean(self, rng):
        for k, (st, dt) in enumerate(WIDEN + NARROW):
            for fmt8 in (0, 1):
                self.reset_marks()
                sats = (0,) if st == 0 else (0, 1)
                frames = self.load_source(rng, st, fmt8, 0x10000 + 0x400 * k)
                frames += [cvt8_frame(VD, VS2, st, dt, fmt8, sat, rng.randrange(5))
                           for sat in sats]
                await self.send(frames + [E.fence()])
                await self.drain()
                await self.cycles(10)
                await self.check_quiet(f"FP8 CVT {NAMES[st]} to {NAMES[dt]} {F8[fmt8]}")

    async def per_case(self, rng):
        g = self.g
        for k, (sub, st, dt, fmt8, sat) in enumerate(CASES):
            lane = rng.randrange(g.nlanes)
            label = (f"block {BLK_CVT} slot {sub} lane {lane} FP8 CVT {NAMES[st]} to "
                     f"{NAMES[dt]} {F8[fmt8]} SAT {sat}")
            src = 0x12000 + 0x400 * k
            await self.send(self.load_source(rng, st, fmt8, src) + [E.fence()])
            await self.drain()
            self.reset_marks()
            await self.inject(PIPE_CVT, lane, BLK_CVT, sub)
            self.watch = True  # the next SH_MISC grant is the conversion's first pass
            await self.send([cvt8_frame(VD, VS2, st, dt, fmt8, sat, htag=0x900 + k)])
            self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
            sw = widths(st, dt)[0]
            await self.send([E.seg_load(VS2, src, sew=sw, htag=0x980 + k),  # FLUSHED
                             E.clrtrap()] + self.rewrite_dst(st, dt) + [E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.check_safety(label, PIPE_CVT, lane, BLK_CVT, sub)
            self.check_latency(f"RESIDUE {label}")
            await self.clear(BLK_CVT)

    async def flush_cycle(self, rng):
        """The rounder's checker armed, the FP8 conversion sent j cycles after
        an older FMA whose NV trap flushes it. Registers (LMUL 4, FP32): FMA
        v8 = v0 x v4 (inf x 0), conversion v12 <- v16 (FP32 to E4M3, one
        destination register)."""
        g = self.g
        n = 4 * g.vlen // 32
        vd8 = 12
        self.set_memory(0x18000, pack([INF32] * n, 32))
        self.set_memory(0x18400, pack([ZERO32] * n, 32))
        self.set_memory(0x18800, pack([ONE32 + rng.randrange(1 << 20) for _ in range(n)], 32))
        outcomes = []
        for j in range(4, 24):
            lane = rng.randrange(g.nlanes)
            label = f"flush sweep j={j} lane {lane}"
            await self.send([E.settrap(0), E.setvl(n, 32, 4), E.load(0, 0x18000),
                             E.load(4, 0x18400), E.load(VS2, 0x18800), E.settrap(C.NV),
                             E.fence()])
            await self.drain()
            self.reset_marks()
            await self.inject(PIPE_CVT, lane, BLK_CVT, 0)
            self.watch = True
            await self.send([E.fma(C.MUL, 8, 0, 4, htag=0x9C0 + j)])  # NV trap, element 0
            await self.cycles(j)
            await self.send([cvt8_frame(vd8, VS2, C.T_FP32, 0, 0, htag=0x9D0 + j),  # FLUSHED
                             E.clrtrap(), E.settrap(0)])
            await self.drain()
            await self.cycles(10)
            fl = self.flushes[0] if self.flushes else None
            self.check(fl is not None, f"{label}: no ctl.flush seen")
            gr = self.grants[0] if self.grants else None
            rel = None if gr is None or fl is None else gr + CVT_IN + CMP_AFTER_IN - fl
            outcomes.append((j, rel, bool(self.reports)))
            if self.reports:
                where = "?" if rel is None else f"{rel:+d}"
                await self.check_safety(f"{label} (check {where} from the flush)", PIPE_CVT,
                                        lane, BLK_CVT, 0)
                await self.clear(BLK_CVT)
                continue
            # never taken: the conversion entered the converter no earlier than
            # the flush cycle (one that entered before it is checked whatever
            # the flush does)
            entered = None if rel is None else rel - CMP_AFTER_IN
            if entered is not None and entered < 0:
                self.fail(f"{label}: the injected conversion entered the converter "
                          f"{-entered} cycles before the flush cycle and was not reported")
            self.reset_marks()
            await self.send([cvt8_frame(vd8, VS2, C.T_FP32, 0, 0, htag=0x9E0 + j)])
            self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
            await self.send([E.clrtrap(), E.load(vd8, REWRITE), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.check_safety(f"{label}: flip kept over the flush", PIPE_CVT, lane,
                                    BLK_CVT, 0)
            await self.clear(BLK_CVT)
        self.logger.info("flush sweep (rounder check cycle vs flush cycle, reported): "
                         + ", ".join(f"j={j}: {'-' if d is None else f'{d:+d}'} {r}"
                                     for j, d, r in outcomes))
        self.check(any(d is not None and abs(d) <= 1 for _, d, _ in outcomes),
                   f"flush sweep: no check within one cycle of the flush cycle ({outcomes})")

    async def body(self):
        rng = self.cfg.rng("cvt_fp8_residue")
        self.reset_marks()
        try:
            self.dut.u_safety.res_any  # noqa: B018 (visibility)
            self.dut.ctl.flush  # noqa: B018
            self.dut.sh_rd[SH_MISC].gnt  # noqa: B018
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: u_safety.res_any, ctl.flush or sh_rd of ogv_top are not "
                      f"visible ({exc})")
            return
        cocotb.start_soon(self.monitor())
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and _val(self.dut.fault_level_o) == 0, f"level {lvl} at start")
        await self.clean(rng)
        await self.per_case(rng)
        await self.flush_cycle(rng)
        # every register the machine-checked or flushed conversions may have written
        n32 = self.g.vlen // 32
        await self.send([E.settrap(0), E.setvl(8 * n32, 32, 8)]
                        + [E.load(r, 0x1C000 + 0x400 * k) for k, r in enumerate((0, 8, 16, 24))]
                        + [E.fence()])
        await self.drain()
