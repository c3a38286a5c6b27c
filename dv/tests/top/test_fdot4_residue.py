"""Residue errors in FDOT4 beats, injected through SAF_INJECT at the top level
(FMA lane chapter, residue checks of the FDOT4 blocks). For every checker
slot that an FDOT4 beat uses (the formatter slot with the FP8 operand-field
identity, the aligner's two stages, the multiplier slot with the FP8
product and fixed-point sum identities, the FDOT4 adder identity, the
anticipator, the normalizer and the rounder), in both sub-datapaths and
twice each (random lane, random format pair, vector-vector and
vector-scalar): the flip is armed at that lane, block and sub-datapath of
every FMA pipe, the one FDOT4 sent completes MCHECK with cause RESIDUE, no
flags, element 0 (reference model), the younger load is FLUSHED until
CLRTRAP, and the safety manager records exactly one report: SAF_SYND bit 0,
fault level 2 on ``fault_level_o`` and SAF_LEVEL, SAF_FIRST (VALID, SRC 0,
LANE, BLOCK, SUB as injected, a pipe of the configuration), SAF_CNT(0) = 1,
SAF_RCNT(block) = 1 and no other block counter, IRQ_STATUS.FAULT and
``irq_fault_o``. Every pipe must report at least once over the cases.

Fault latency per case, as the FMA residue test measures it: from the
cycle the first beat is at its checker's stage (launch in C0, lane stage
Sk in pipe cycle C(k+1); formatter S2, first aligner stage S3, second
aligner stage and multiplier slot S4, adder and anticipator S5, normalizer
and rounder S6) to ``fault_level_o`` and ``irq_fault_o``: at most 8
cycles. FDOT4 sums with no injection (every format pair, special values)
raise no report.

Injection in the flush cycle: an FDOT4 with an adder injection on its
first beat is sent 0 to 24 cycles behind an FMA that traps (inf x 0, NV
enabled), so that its check falls before, in and after the cycle of
``ctl.flush``; every report is counted once, the FMA completes TRAP and
the FDOT4 FLUSHED, and the sweep must hold a check in the flush cycle."""

import cocotb
import pyuvm

from env.ogv_fp8_stim import FORMAT_PAIRS, KINDS, dot_elem
from env.ogv_residue_base import OgvFmaResidueTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E




def fin8(word):
    """Four FP8 bytes made finite and non-zero in both formats."""
    return (word & 0xEFEFEFEF) | 0x08080808


@pyuvm.test()
class TestFdot4Residue(OgvFmaResidueTest):
    def operands(self, rng, fa, fb, base, n):
        """FDOT4 operands at base (a, b, accumulator words): finite non-zero
        FP8 codes (bit 4 clear: no E4M3 NaN, no E5M2 infinity or NaN; bit 3
        set: not zero) and accumulators in [1, 2) of either sign, so that every
        beat runs the datapath (no special result, no zero product)."""
        elems = [dot_elem(fa, fb, rng, "random") for k in range(n)]
        elems = [(fin8(a), fin8(b), (c & 0x807FFFFF) | (0x7F << 23)) for a, b, c in elems]
        for k in range(3):
            self.set_memory(base + 0x100 * k, pack([e[k] for e in elems], 32))

    async def quiet_runs(self, rng):
        """FDOT4 over every pair and operand kind with no injection: no report."""
        n = self.g.vlen // 32
        for m, (fa, fb) in enumerate(FORMAT_PAIRS):
            base = 0x6000 + 0x400 * m
            elems = [dot_elem(fa, fb, rng, rng.choice(KINDS)) for _ in range(n)]
            for k in range(3):
                self.set_memory(base + 0x100 * k, pack([e[k] for e in elems], 32))
            self.reset_marks()
            await self.send([E.setvl(n, 32, 1), E.settrap(0), E.load(1, base),
                             E.load(2, base + 0x100), E.load(3, base + 0x200),
                             E.fdot4(3, 1, 2, fa, fb, rm=rng.randrange(5)),
                             E.fdot4(4, 1, 2, fa, fb, rm=rng.randrange(5),
                                     scalar=rng.getrandbits(32)), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.check_quiet(f"FDOT4 {fa}x{fb} without injection")

    async def per_block(self, rng):
        g = self.g
        n = g.vlen // 32
        cases = [(blk, sub) for blk in C.BLK_FMA for sub in (0, 1)] * 2
        pipes = set()
        for m, (blk, sub) in enumerate(cases):
            lane = rng.randrange(g.nlanes)
            fa, fb = FORMAT_PAIRS[rng.randrange(4)]
            vs = m % 3 == 1
            label = (f"block {blk} sub {sub} lane {lane} F8A {fa} F8B {fb}"
                     + (" vector-scalar" if vs else ""))
            base = 0x8000 + 0x400 * (m % 16)
            self.operands(rng, fa, fb, base, n)
            await self.send([E.setvl(n, 32, 1), E.load(6, base), E.load(7, base + 0x100),
                             E.load(5, base + 0x200), E.fence()])
            await self.drain()
            self.reset_marks()
            await self.arm(lane, blk, sub)
            self.launch_watch = True  # the next FMA pipe read is the FDOT4's first beat
            self.sb.model.inject_residue()
            scalar = fin8(rng.getrandbits(32)) if vs else None
            await self.send([E.fdot4(5, 6, 7, fa, fb, rm=rng.randrange(5), scalar=scalar,
                                     htag=0x700 + m),
                             E.load(9, base, htag=0x780 + m),  # FLUSHED
                             E.clrtrap(), E.load(5, base + 0x200), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.disarm(lane)
            first = await self.reg_read(C.REG_SAF_FIRST)
            pipe = (first >> C.SAF_PIPE_LSB) & 3
            self.check(pipe < g.nfma, f"{label}: SAF_FIRST.PIPE {pipe} past the pipes")
            pipes.add(pipe)
            await self.check_safety(f"{label} pipe {pipe}", None, lane, blk, sub)
            self.check_latency(f"RESIDUE FDOT4 {label}", blk, "FDOT4")
            await self.clear(blk)
        self.check(pipes == set(range(g.nfma)),
                   f"FDOT4 injections reached pipes {sorted(pipes)} only, not all {g.nfma}")

    async def flush_cycle(self, rng):
        """An adder injection into the first beat of an FDOT4 that is younger
        than a trapping FMA (FP32 MUL, LMUL 4, inf x 0 with NV enabled), the
        FDOT4 sent 0 to 24 cycles after it: its check falls before, in or
        after the flush cycle (or its beat is never launched). A report is
        counted once (SAF_CNT(0) = 1, SAF_RCNT(adder) = 1); the FMA completes
        TRAP and the FDOT4 FLUSHED (model); the sweep must hold a check in the
        flush cycle itself."""
        g = self.g
        n4 = 4 * g.vlen // 32
        n = g.vlen // 32
        self.set_memory(0xA000, pack([0x7F800000] * n4, 32))
        self.set_memory(0xA400, pack([0] * n4, 32))
        self.operands(rng, 0, 1, 0xA800, n)
        lane = rng.randrange(g.nlanes)
        outcomes = []
        for gap in range(25):
            await self.send([E.settrap(0), E.setvl(n4, 32, 4), E.load(4, 0xA000),
                             E.load(8, 0xA400), E.setvl(n, 32, 1), E.load(28, 0xA800),
                             E.load(29, 0xA900), E.load(24, 0xAA00), E.settrap(C.NV),
                             E.fence()])
            await self.drain()
            self.reset_marks()
            await self.arm(lane, C.BLK_ADD, 0)
            await self.send([E.setvl(n4, 32, 4), E.fma(C.MUL, 16, 4, 8, htag=0x7C0 + gap)])
            await self.env.driver.idle()
            await self.cycles(gap)
            await self.send([E.setvl(n, 32, 1),
                             E.fdot4(24, 28, 29, 0, 1, htag=0x7E0 + gap),  # FLUSHED
                             E.clrtrap(), E.settrap(0)])
            await self.drain()
            await self.cycles(10)
            await self.disarm(lane)  # an injection that found no beat
            fl = self.flushes[0] if self.flushes else None
            chk = self.reports[0] - 1 if self.reports else None
            where = ("no check" if chk is None or fl is None else
                     "before" if chk < fl else "same" if chk == fl else "after")
            outcomes.append((gap, where, chk - fl if chk is not None and fl is not None
                             else None))
            self.check(fl is not None, f"flush sweep gap {gap}: no ctl.flush seen")
            if chk is not None:
                await self.check_safety(f"FDOT4 flush sweep gap {gap} ({where} the flush "
                                        f"cycle)", None, lane, C.BLK_ADD, 0)
            await self.clear(C.BLK_ADD)
        self.logger.info("FDOT4 flush sweep (gap, check cycle vs flush cycle): "
                         + ", ".join(f"{k}: {w}{'' if d is None else f' ({d:+d})'}"
                                     for k, w, d in outcomes))
        self.check(any(w == "same" for _, w, _ in outcomes),
                   f"FDOT4 flush sweep: no check fell in the flush cycle ({outcomes})")

    async def body(self):
        rng = self.cfg.rng("fdot4_residue")
        self.reset_marks()
        try:
            self.dut.u_safety.res_any  # noqa: B018 (visibility)
            self.dut.ctl.flush  # noqa: B018
            for i in range(3 * self.g.nfma):
                self.dut.fma_rd[i].req  # noqa: B018
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: u_safety.res_any or fma_rd of ogv_top are not visible "
                      f"({exc})")
            return
        cocotb.start_soon(self.monitor())
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        await self.quiet_runs(rng)
        await self.per_block(rng)
        await self.flush_cycle(rng)
        # the machine-checked destination is unspecified: rewrite it
        n = self.g.vlen // 32
        await self.send([E.settrap(0), E.setvl(n, 32, 1), E.load(5, 0x9000),
                         E.load(4, 0x9100), E.load(3, 0x9200), E.fence()])
        await self.drain()
