"""Residue errors of the FMA lanes injected through SAF_INJECT at the top level.

Per FMA block (formatter, both aligner stages, multiplier, adder, LZA,
normalizer, rounder; wide and narrow sub-datapath; a random lane; twice per
block and sub-datapath, and FP64 at the adder and the PREC 53 rounder):
TARGET 0 arms one residue flip at that lane, block and sub-datapath of every
FMA pipe (the pipe an instruction takes is issue's choice) and the one FMA
sent completes MCHECK with cause RESIDUE, no flags, element 0 (model); the
younger load is FLUSHED until CLRTRAP; the flips left armed in the other
pipes are replaced by block code 6 (no FMA checker). Every pipe must report
at least once over the cases. The safety manager records exactly one
report: SAF_SYND bit 0, fault level 2 on ``fault_level_o`` and SAF_LEVEL,
SAF_FIRST (VALID, SRC 0, a pipe of the configuration, LANE, BLOCK, SUB as
injected), SAF_CNT(0) = 1, SAF_RCNT(block) = 1 and no other block counter,
IRQ_STATUS.FAULT and ``irq_fault_o``.

Fault latency, for every per-block case: from the cycle the injected beat
is at its checker's stage to ``fault_level_o`` and to ``irq_fault_o``, at most
8 cycles (the requirement). The start is the testbench's own: the flip is
applied to the first beat of the one FMA sent after arming, that beat is
launched in the first cycle after arming in which an FMA pipe drives a VRF
read (C0 of the FMA pipe chapter's stage map), lane stage Sk is pipe cycle
C(k+1), and the block's stage is the stage its checker compares in, the FMA
lane chapter's (formatter S2, aligner first stage S3, aligner second stage
and multiplier S4, adder and LZA S5, normalizer and every rounder S6: the
normalizer and the 32-bit rounders are compared in S6 on their S5 operands
registered at the end of S5). The checkers' residue
reports are not used for the start, so a late checker-to-report path counts
against the limit.

Paired FP32 with one half NaN or subnormal and the other half normal: no
residue report without injection (results against the model); an injection
into the normal half's adder (or rounder) reports that half's block only:
besides the safety manager's registers, the FMA checkers' report ports of
ogv_top (``residue_fault``, FMA pipe chapter: index (pipe x NLANES + lane)
x 16 + sub x 8 + checker) are watched while the injected FMA runs, and
exactly one report, on a port of the injected lane and sub-datapath, is
seen.

Injection in the flush cycle: a trapping FMA (inf * 0 with the NV trap
enabled) is followed by younger FMAs whose leading beats are infinite (the
adder check is off for them) and whose first finite beat takes an adder
injection; the number of infinite beats is swept so that the check falls
before, in and after the cycle of ``ctl.flush``. In every case the report is
counted once (SAF_CNT(0) = 1, SAF_RCNT(adder) = 1), the trapping FMA
completes TRAP and the younger ones FLUSHED (model); the sweep must contain a
check in the flush cycle itself. An injection whose beat is never launched
stays armed and is disarmed by a write with block code 6 (divide: no FMA
checker)."""

import cocotb
import pyuvm

from env.ogv_fault_mon import sig_val as _val
from env.ogv_residue_base import OgvFmaResidueTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

ONE32, INF32, ZERO32, QNAN32 = 0x3F800000, 0x7F800000, 0, 0x7FC00000



@pyuvm.test()
class TestResidueFault(OgvFmaResidueTest):
    # ------------------------------------------------------------ monitors
    def sample(self, cycle):
        if self.port_watch:
            self.ports += [i for i, v in enumerate(self.res_ports) if _val(v) == 1]

    def reset_marks(self):
        super().reset_marks()
        self.ports, self.port_watch = [], False

    # ------------------------------------------------------------ parts
    async def per_block(self, rng):
        """One injection per FMA block and sub-datapath, then FP64 at the rounder."""
        g = self.g
        cases = [(blk, sub, C.FP32) for blk in C.BLK_FMA for sub in (0, 1)]
        cases += [(blk, sub, C.FP32) for blk in C.BLK_FMA for sub in (0, 1)]
        cases.append((C.BLK_ROUND, 0, C.FP64))  # the PREC 53 rounder in S6
        cases.append((C.BLK_ADD, 0, C.FP64))
        pipes = set()
        for blk, sub, fmt in cases:
            lane = rng.randrange(g.nlanes)
            label = f"block {blk} sub {sub} {C.FMT_NAMES[fmt]} lane {lane}"
            sew = 64 if fmt == C.FP64 else 32
            src = 0x5000 if sew == 32 else 0x5400
            await self.send([E.setvl(g.vlen // sew, sew, 1), E.load(6, src, sew=sew),
                             E.load(7, src, sew=sew), E.fence()])
            await self.drain()
            self.reset_marks()
            await self.arm(lane, blk, sub)
            self.launch_watch = True  # the next FMA pipe read is the FMA's first beat
            self.sb.model.inject_residue()
            await self.send([E.fma(C.MACC, 7, 6, 6, fmt=fmt, htag=0x700 + blk),
                             E.load(9, src, sew=sew, htag=0x780 + blk),  # FLUSHED
                             E.clrtrap(), E.load(7, src, sew=sew), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.disarm(lane)
            first_word = await self.reg_read(C.REG_SAF_FIRST)
            pipe = (first_word >> C.SAF_PIPE_LSB) & 3
            self.check(pipe < g.nfma, f"{label}: SAF_FIRST.PIPE {pipe} past the pipes")
            pipes.add(pipe)
            await self.check_safety(f"{label} pipe {pipe}", None, lane, blk, sub)
            self.check_latency(f"RESIDUE {label}", blk)
            await self.clear(blk)
        self.logger.info(f"per-block injections reported by pipes {sorted(pipes)}")
        self.check(pipes == set(range(g.nfma)),
                   f"per-block injections reached pipes {sorted(pipes)} only, "
                   f"not all {g.nfma}")

    async def paired_halves(self, rng):
        """Paired FP32, one half NaN or subnormal: no report; injection in one half."""
        g = self.g
        n32 = g.vlen // 32
        await self.send([E.setvl(n32, 32, 1), E.settrap(0)])

        def normal():
            return (rng.randrange(120, 135) << 23) | rng.getrandbits(23) | (
                rng.getrandbits(1) << 31)

        def odd_half(kind):
            if kind == "nan":
                return rng.choice([QNAN32, 0xFFC00001, 0x7F800001])  # quiet and signalling
            return rng.randrange(1, 1 << 23) | (rng.getrandbits(1) << 31)  # subnormal

        addr = 0x7000
        for kind in ("nan", "sub"):
            for half in (0, 1):
                a = [normal() for _ in range(n32)]
                b = [normal() for _ in range(n32)]
                c = [normal() for _ in range(n32)]
                for i in range(half, n32, 2):
                    a[i] = odd_half(kind)
                    if kind == "sub":
                        c[i] = odd_half(kind)
                self.set_memory(addr, pack(a, 32))
                self.set_memory(addr + 0x100, pack(b, 32))
                self.set_memory(addr + 0x200, pack(c, 32))
                self.reset_marks()
                rm = rng.randrange(5)
                await self.send([E.load(20, addr), E.load(21, addr + 0x100),
                                 E.load(22, addr + 0x200),
                                 E.fma(C.MACC, 22, 20, 21, rm=rm),
                                 E.fma(C.MUL, 23, 20, 21, rm=rm),
                                 E.fma(C.NMSAC, 22, 21, 20, rm=rm), E.fence()])
                await self.drain()
                await self.cycles(10)
                await self.check_quiet(f"paired FP32, {kind} in the "
                                       f"{'low' if half == 0 else 'high'} half")
                # injection into the other (normal) half: only that half's block
                sub = 1 - half
                for blk in (C.BLK_ADD, C.BLK_ROUND):
                    lane = rng.randrange(g.nlanes)
                    label = (f"paired FP32, {kind} in sub {half}, injection block {blk} "
                             f"sub {sub} lane {lane}")
                    await self.send([E.load(22, addr + 0x200), E.fence()])
                    await self.drain()
                    self.reset_marks()
                    await self.arm(lane, blk, sub)
                    self.sb.model.inject_residue()
                    self.port_watch = True
                    await self.send([E.fma(C.MACC, 22, 20, 21, rm=rm, htag=0x7A0 + blk),
                                     E.clrtrap(), E.load(22, addr + 0x200), E.fence()])
                    await self.drain()
                    await self.cycles(10)
                    self.port_watch = False
                    await self.disarm(lane)
                    await self.check_safety(label, None, lane, blk, sub)
                    # port index: (pipe x NLANES + lane) x 16 + sub x 8 + checker
                    where = [((i // 16) % g.nlanes, (i % 16) // 8) for i in self.ports]
                    self.check(len(self.ports) == 1 and where[0] == (lane, sub),
                               f"{label}: FMA checker reports on ports {self.ports} "
                               f"((lane, sub) {where}), expected one of lane {lane} sub {sub}")
                    await self.clear(blk)
                addr += 0x400

    async def flush_cycle(self, rng):
        """Injected residue error at, before and after the cycle of a flush."""
        g = self.g
        n4 = 4 * g.vlen // 32  # elements of an LMUL 4 group
        per_beat = g.beat_bytes // 4
        beats = n4 // per_beat
        self.set_memory(0x8000, pack([INF32] * n4, 32))
        self.set_memory(0x8400, pack([ZERO32] * n4, 32))
        self.set_memory(0x8800, pack([ONE32] * n4, 32))
        lane = rng.randrange(g.nlanes)
        outcomes = []
        for j in range(beats):
            pat = [INF32] * (j * per_beat) + [ONE32] * ((beats - j) * per_beat)
            self.set_memory(0x8C00, pack(pat, 32))
            await self.send([E.settrap(0), E.setvl(n4, 32, 4), E.load(4, 0x8000),
                             E.load(8, 0x8400), E.load(12, 0x8800), E.load(24, 0x8800),
                             E.load(28, 0x8C00), E.settrap(C.NV), E.fence()])
            await self.drain()
            self.reset_marks()
            await self.arm(lane, C.BLK_ADD, 0)
            frames = [E.fma(C.MUL, 16, 4, 8, htag=0x7C0 + j)]  # inf * 0: NV trap
            if g.nfma > 1:  # keeps the other pipe busy: infinite, no flag
                frames.append(E.fma(C.MUL, 20, 4, 12, htag=0x7D0 + j))
            frames += [E.fma(C.MACC, 24, 28, 12, htag=0x7E0 + j),  # first finite beat j
                       E.clrtrap(), E.settrap(0)]
            await self.send(frames)
            await self.drain()
            await self.cycles(10)
            await self.disarm(lane)  # an injection that found no beat
            fl = self.flushes[0] if self.flushes else None
            chk = self.reports[0] - 1 if self.reports else None
            where = ("no check" if chk is None or fl is None else
                     "before" if chk < fl else "same" if chk == fl else "after")
            outcomes.append((j, where, chk - fl if chk is not None and fl is not None else None))
            self.check(fl is not None, f"flush sweep j={j}: no ctl.flush seen")
            if chk is not None:
                await self.check_safety(f"flush sweep j={j} ({where} the flush cycle)", None,
                                        lane, C.BLK_ADD, 0)
            await self.clear(C.BLK_ADD)
            await self.send([E.load(16, 0x8800), E.load(20, 0x8800), E.load(24, 0x8800),
                             E.fence()])
            await self.drain()
        self.logger.info("flush sweep (infinite leading beats, check cycle vs flush cycle): "
                         + ", ".join(f"j={j}: {w}{'' if d is None else f' ({d:+d})'}"
                                     for j, w, d in outcomes))
        self.check(any(w == "same" for _, w, _ in outcomes),
                   f"flush sweep: no check fell in the flush cycle ({outcomes})")

    async def body(self):
        rng = self.cfg.rng("residue")
        g = self.g
        self.reset_marks()
        try:
            self.dut.u_safety.res_any
            self.dut.ctl.flush
            self.res_ports = [self.dut.residue_fault[i].valid
                              for i in range(16 * g.nlanes * g.nfma)]
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: u_safety.res_any, ctl.flush or residue_fault of ogv_top "
                      f"are not visible ({exc})")
            return
        cocotb.start_soon(self.monitor())
        n32 = g.vlen // 32
        self.set_memory(0x5000, pack([ONE32] * n32, 32))
        self.set_memory(0x5400, pack([0x3FF0000000000000] * (g.vlen // 64), 64))
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and _val(self.dut.fault_level_o) == 0, f"level {lvl} at start")
        await self.per_block(rng)
        await self.paired_halves(rng)
        await self.flush_cycle(rng)
        # every register the machine checks or flushed FMAs may have written
        await self.send([E.settrap(0), E.setvl(8 * n32, 32, 8)]
                        + [E.load(r, 0x9000 + 0x400 * k) for k, r in enumerate((0, 8, 16, 24))]
                        + [E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
