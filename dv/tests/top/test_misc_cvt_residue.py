"""Residue checks of the converters at the top level (misc and convert pipe
chapter, Residue checking and Injection; registers chapter, SAF_INJECT and
residue block codes).

Per checker and slot (block 7 rounder: FP to FP and integer to FP; block
10 integer-to-FP normalizer; block 11 FP-to-integer path; SUB the converter
slot, slot 1 only with pairs of 16- and 32-bit types; a random lane):
TARGET 0, PIPE 3 arms one flip in that lane's converter, and the one CVT
sent after it (a whole LMUL 1 source group, so that its first pass converts
an active element in every lane and slot) completes MCHECK with cause
RESIDUE, no flags, element 0 (model); the younger load is FLUSHED until
CLRTRAP. The safety manager records exactly one report: SAF_SYND bit 0,
fault level 2 on ``fault_level_o`` and SAF_LEVEL, SAF_FIRST (VALID, SRC 0,
PIPE 3, LANE, BLOCK, SUB as armed), SAF_CNT(0) = 1, SAF_RCNT(block) = 1
and no other block counter, IRQ_STATUS.FAULT and ``irq_fault_o``.

Fault latency, for every case: from the cycle the armed checker compares
the injected conversion to ``fault_level_o`` and to ``irq_fault_o``, at most
8 cycles (the requirement). The start is the testbench's own: the injected
conversion is in the CVT's first pass, whose read is the first grant of the
shared VRF read port to the misc and convert pipe (``SH_MISC``, VRF chapter)
after arming; in the chapter's latency table that grant is cycle 0, the
converter takes the conversion in cycle 2 (``in_valid_i``, cycle t), the
normalizer and FP-to-integer comparisons are made in t + 2 and the
rounder's in t + 3 (Residue checking, Cycles). The converter's own error
outputs and the safety manager's report are not used for the start.

A correct conversion stream reports nothing: before the injections, one CVT
of every checked kind (FP to FP, integer to FP, FP to integer, both slots)
runs on random sources with no report (SAF_SYND and SAF_CNT(0) zero).

Injection in the flush cycle: an LMUL 4 FMA (inf x 0 with the NV trap
enabled) traps, and a younger FP32-to-int32 CVT, sent j cycles after it, is
FLUSHED (model); the FP-to-integer checker (block 11) is armed, so the
injected conversion is the CVT's first, and j moves its check cycle across
the cycle of ``ctl.flush``. When the conversion reaches the
converter the report is counted once (SAF_CNT(0) = 1, SAF_RCNT(11) = 1); a
conversion that never reaches it leaves the flip armed, and the next
FP-to-integer CVT after CLRTRAP takes it (MCHECK RESIDUE, one report). The
sweep must contain a check in the flush cycle itself."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env import ogv_cvt_values as CV
from env.ogv_fault_mon import sig_val as _val
from env.ogv_residue_base import OgvResidueTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
PIPE_CVT = 3  # SAF_INJECT.PIPE of the divide and convert units
# residue block codes of the converter checkers (registers chapter)
BLK_CVT, BLK_CVT_NORM, BLK_CVT_INT = 7, 10, 11
SH_MISC = 3  # shared VRF read port client of the misc and convert pipe (VRF chapter)
CVT_IN = 2  # cycle of the converter input after the read grant (misc chapter, Latency)
# cycle of each checker's comparison after the converter input (Residue checking)
CMP_AFTER_IN = {BLK_CVT: 3, BLK_CVT_NORM: 2, BLK_CVT_INT: 2}
INF32, ZERO32, ONE32 = 0x7F800000, 0, 0x3F800000
VS2, VD = 16, 8
TYPE_NAMES = ["FP64", "FP32", "FP16", "BF16", "int32", "uint32", "int64", "uint64"]
REWRITE = 0x20000  # data that overwrite a machine-checked destination



@pyuvm.test()
class TestMiscCvtResidue(OgvResidueTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    # ------------------------------------------------------------ monitors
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

    # ------------------------------------------------------------ registers
    def check_latency(self, label, block):
        if not self.grants or self.t_lvl is None or self.t_irq is None:
            self.fail(f"{label}: SH_MISC grant / level / interrupt not seen "
                      f"({self.grants[:1]}, {self.t_lvl}, {self.t_irq})")
            return
        grant = self.grants[0]
        chk = grant + CVT_IN + CMP_AFTER_IN[block]
        lvl, irq = self.t_lvl - chk, self.t_irq - chk
        self.logger.info(f"FAULT LATENCY {label}: first pass read granted at cycle {grant}, "
                         f"compared in {chk}; fault_level_o +{lvl}, irq_fault_o +{irq} cycles "
                         f"(limit {LIMIT})")
        self.perf_check(f"{label} checker to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} checker to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    # ------------------------------------------------------------ stimulus
    def load_source(self, rng, stype, addr):
        """A whole LMUL 1 source group of random elements of stype at addr;
        frames that set VL and load it into VS2."""
        sw = C.TYPE_WIDTH[stype]
        n = self.g.vlen // sw
        self.set_memory(addr, pack([CV.random_source(stype, rng) for _ in range(n)], sw))
        return [E.setvl(n, sw, 1), E.load(VS2, addr, sew=sw)]

    def cvt(self, stype, dtype, htag=0):
        return E.misc(C.CVT, VD, 0, VS2, fmt=0, stype=stype, dtype=dtype, htag=htag)

    def rewrite_dst(self, dtype, stype, addr, vd=VD):
        """Frames that overwrite the (unspecified) destination group of a
        machine-checked LMUL 1 CVT with loaded data."""
        sw, dw = C.TYPE_WIDTH[stype], C.TYPE_WIDTH[dtype]
        regs = max(1, dw // sw)
        n = regs * self.g.vlen // dw
        return [E.setvl(n, dw, regs), E.load(vd, addr, sew=dw)]

    # ------------------------------------------------------------ parts
    CLEAN = [(C.T_FP64, C.T_FP32), (C.T_FP32, C.T_FP16), (C.T_FP16, C.T_FP32),
             (C.T_I32, C.T_FP32), (C.T_I64, C.T_FP64), (C.T_U32, C.T_BF16),
             (C.T_FP32, C.T_I32), (C.T_FP64, C.T_U64), (C.T_BF16, C.T_I32),
             (C.T_FP32, C.T_FP32)]

    async def clean(self, rng):
        """Every checked kind on random sources: no report."""
        for k, (st, dt) in enumerate(self.CLEAN):
            self.reset_marks()
            await self.send(self.load_source(rng, st, 0x10000 + 0x400 * k)
                            + [self.cvt(st, dt), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.check_quiet(f"CVT {TYPE_NAMES[st]} to {TYPE_NAMES[dt]}")

    # (block, sub, stype, dtype): a conversion the armed checker checks in that slot
    CASES = [
        (BLK_CVT, 0, C.T_FP64, C.T_FP32), (BLK_CVT, 0, C.T_FP32, C.T_FP16),
        (BLK_CVT, 1, C.T_FP32, C.T_FP16), (BLK_CVT, 1, C.T_I32, C.T_FP32),
        (BLK_CVT, 0, C.T_FP16, C.T_FP64),
        (BLK_CVT_NORM, 0, C.T_I64, C.T_FP64), (BLK_CVT_NORM, 0, C.T_I32, C.T_FP32),
        (BLK_CVT_NORM, 1, C.T_U32, C.T_FP32), (BLK_CVT_NORM, 1, C.T_I32, C.T_FP16),
        (BLK_CVT_INT, 0, C.T_FP64, C.T_I64), (BLK_CVT_INT, 0, C.T_FP32, C.T_I32),
        (BLK_CVT_INT, 1, C.T_FP32, C.T_U32), (BLK_CVT_INT, 1, C.T_FP16, C.T_I32),
        (BLK_CVT_INT, 0, C.T_FP64, C.T_U32),
    ]

    async def per_checker(self, rng):
        g = self.g
        for k, (blk, sub, st, dt) in enumerate(self.CASES):
            lane = rng.randrange(g.nlanes)
            label = f"block {blk} slot {sub} lane {lane} CVT {TYPE_NAMES[st]} to {TYPE_NAMES[dt]}"
            src = 0x12000 + 0x400 * k
            await self.send(self.load_source(rng, st, src) + [E.fence()])
            await self.drain()
            self.reset_marks()
            await self.inject(PIPE_CVT, lane, blk, sub)
            self.watch = True  # the next SH_MISC grant is the CVT's first pass
            await self.send([self.cvt(st, dt, htag=0x900 + k)])
            self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
            await self.send([E.load(VS2, src, sew=C.TYPE_WIDTH[st], htag=0x980 + k),  # FLUSHED
                             E.clrtrap()] + self.rewrite_dst(dt, st, REWRITE) + [E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.check_safety(label, PIPE_CVT, lane, blk, sub)
            self.check_latency(f"RESIDUE {label}", blk)
            await self.clear(blk)

    async def flush_cycle(self, rng):
        """The FP-to-integer checker armed, the CVT sent j cycles after an
        older FMA whose NV trap flushes it. Registers (LMUL 4, FP32): FMA
        v8 = v0 x v4 (inf x 0), CVT v12 <- v16 (FP32 to int32)."""
        g = self.g
        n = 4 * g.vlen // 32
        vd_int = 12
        self.set_memory(0x18000, pack([INF32] * n, 32))
        self.set_memory(0x18400, pack([ZERO32] * n, 32))
        self.set_memory(0x18800, pack([ONE32 + rng.randrange(1 << 20) for _ in range(n)], 32))
        outcomes = []
        tries = list(range(8, 20))  # checks about 8 cycles before to 3 after the flush
        while tries:
            j = tries.pop(0)
            lane = rng.randrange(g.nlanes)
            label = f"flush sweep j={j} lane {lane}"
            await self.send([E.settrap(0), E.setvl(n, 32, 4), E.load(0, 0x18000),
                             E.load(4, 0x18400), E.load(VS2, 0x18800), E.settrap(C.NV),
                             E.fence()])
            await self.drain()
            self.reset_marks()
            await self.inject(PIPE_CVT, lane, BLK_CVT_INT, 0)
            self.watch = True  # the CVT's reads
            await self.send([E.fma(C.MUL, 8, 0, 4, htag=0x9C0 + j)])  # NV trap, element 0
            await self.cycles(j)
            await self.send([E.misc(C.CVT, vd_int, 0, VS2, fmt=0, stype=C.T_FP32,
                                    dtype=C.T_I32, htag=0x9D0 + j),  # FLUSHED
                             E.clrtrap(), E.settrap(0)])
            await self.drain()
            await self.cycles(10)
            fl = self.flushes[0] if self.flushes else None
            self.check(fl is not None, f"{label}: no ctl.flush seen")
            gr = self.grants[0] if self.grants else None
            chk = gr + CVT_IN + CMP_AFTER_IN[BLK_CVT_INT] if gr is not None else None
            rel = None if chk is None or fl is None else chk - fl
            where = ("not read" if gr is None else "?" if rel is None else
                     "before" if rel < 0 else "same" if rel == 0 else "after")
            outcomes.append((j, where + ("" if self.reports else ", no report"), rel))
            if self.reports:
                await self.check_safety(f"{label} ({where} the flush cycle)", PIPE_CVT,
                                        lane, BLK_CVT_INT, 0)
                await self.clear(BLK_CVT_INT)
            else:
                # taken by the converter (cycle chk - 2) before the flush cycle:
                # its checks run whatever the flush does, so it must report
                ahead = None if rel is None else CMP_AFTER_IN[BLK_CVT_INT] - rel
                self.check(ahead is None or ahead <= 0,
                           f"{label}: the injected conversion entered the converter "
                           f"{ahead} cycles before the flush cycle and was not reported")
                # the flip stays armed: the next FP-to-integer conversion takes it
                self.reset_marks()
                await self.send([E.misc(C.CVT, vd_int, 0, VS2, fmt=0, stype=C.T_FP32,
                                        dtype=C.T_I32, htag=0x9E0 + j)])
                self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
                await self.send([E.clrtrap(), E.load(vd_int, REWRITE), E.fence()])
                await self.drain()
                await self.cycles(10)
                await self.check_safety(f"{label}: flip kept over the flush", PIPE_CVT,
                                        lane, BLK_CVT_INT, 0)
                await self.clear(BLK_CVT_INT)
            if not tries and len(outcomes) < 28 and not any(d == 0 for _, _, d in outcomes):
                # the command stream's timing moved the check past the flush cycle:
                # aim again from the case nearest to it
                near = min((o for o in outcomes if o[2] is not None),
                           key=lambda o: abs(o[2]), default=None)
                if near is not None:
                    tries.append(max(0, near[0] - near[2] + len(outcomes) % 2))
        self.logger.info("flush sweep (FP-to-integer check cycle vs flush cycle): "
                         + ", ".join(f"j={j}: {w}{'' if d is None else f' ({d:+d})'}"
                                     for j, w, d in outcomes))
        self.check(any(d == 0 and "no report" not in w for _, w, d in outcomes),
                   f"flush sweep: no reported check fell in the flush cycle ({outcomes})")

    async def body(self):
        rng = self.cfg.rng("cvt_residue")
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
        await self.per_checker(rng)
        await self.flush_cycle(rng)
        # every register the machine-checked or flushed CVTs may have written
        n32 = self.g.vlen // 32
        await self.send([E.settrap(0), E.setvl(8 * n32, 32, 8)]
                        + [E.load(r, 0x1C000 + 0x400 * k) for k, r in enumerate((0, 8, 16, 24))]
                        + [E.fence()])
        await self.drain()
