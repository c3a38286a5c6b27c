"""Lane-compare diagnostic on FDOT4 (programming model: FDOT4 takes the
lane-compare diagnostic like an FP32 FMA).

Armed FDOT4 without injection, every format pair, vector-vector and
vector-scalar, a partial last beat: LC_CTRL.ARM right before it, followed
at once by an unarmed FDOT4 that accumulates onto its result. After arming
LC_STATUS reads BUSY and LC_RESULT 0; after the instruction DONE, never
MISMATCH; one diagnosed completion in the pipes (``pipe_lc_end``);
LC_PASSCNT one more; LC_RESULT VALID with PPB 2 (an FP32 instruction) and
PASSES = 2 x the destination beats up to VL (registers chapter); no
lane-compare report at the safety manager; every response and the register
file after each case against the reference model.

Injected mismatch (TARGET 3, a flip of one result bit of one lane of every
pipe; sub-datapath 0 and 1, twice each, random lanes and format pairs): the
FDOT4 completes MCHECK with cause LANE_CMP, no flags, element 0 (model), the
younger load is FLUSHED until CLRTRAP; LC_STATUS DONE and MISMATCH; exactly
one report: SAF_SYND bit 5, SAF_CNT(5) = 1, SAF_FIRST (SRC 5, LANE the even
lane of the pair, BLOCK 0, SUB 0), fault level 2, IRQ_STATUS.FAULT and
``irq_fault_o``; LC_RESULT VALID with BEAT 0, PAIR, PASS 0, RES 1, FLAGS 0;
the fault reaches ``fault_level_o`` and ``irq_fault_o`` within 8 cycles of
the compare (C8 of the first pass of beat 0). Every pipe must report."""

import pyuvm

from env.ogv_fp8_stim import FORMAT_PAIRS, dot_elem
from env.ogv_lc_base import OgvLaneCompareTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestFdot4LaneCompare(OgvLaneCompareTest):
    def fill(self, rng, base, fa, fb):
        """a, b and accumulator words of one register each at base, +0x100, +0x200."""
        n = self.g.vlen // 32
        elems = [dot_elem(fa, fb, rng, rng.choice(("random", "random", "cancel", "special")))
                 for _ in range(n)]
        for k in range(3):
            self.set_memory(base + 0x100 * k, pack([e[k] for e in elems], 32))

    def result_word(self, steps, beat=0, pair=0, npass=0, res=0, flags=0):
        ppb = 2
        return (C.LCR_VALID | (ppb << C.LCR_PPB_LSB) | (flags << C.LCR_FLAGS)
                | (res << C.LCR_RES) | (npass << C.LCR_PASS_LSB) | (pair << C.LCR_PAIR_LSB)
                | (beat << C.LCR_BEAT_LSB) | (ppb * steps))

    async def lc_result(self, label, want, passcnt):
        got = await self.reg_read(C.REG_LC_RESULT)
        self.check(got == want, f"{label}: LC_RESULT 0x{got:08x}, expected 0x{want:08x}")
        n = await self.reg_read(C.REG_LC_PASSCNT)
        self.check(n == passcnt, f"{label}: LC_PASSCNT {n}, expected {passcnt}")

    async def check_mismatch(self, label, lane):
        await self.lc_status(label, C.LC_DONE | C.LC_MISMATCH)
        return await super().check_mismatch(label, lane)

    async def load3(self, base, vl=None):
        n = self.g.vlen // 32
        await self.send([E.setvl(n, 32, 1), E.load(1, base), E.load(2, base + 0x100),
                         E.load(3, base + 0x200)]
                        + ([E.setvl(vl, 32, 1)] if vl is not None else []) + [E.fence()])
        await self.drain()

    async def armed_clean(self, rng):
        g = self.g
        n = g.vlen // 32
        cases = [(fa, fb, vs, short) for fa, fb in FORMAT_PAIRS for vs in (False, True)
                 for short in (0,)]
        cases += [(0, 1, False, 1), (1, 1, True, 3 if n > 3 else 1)]
        for k, (fa, fb, vs, short) in enumerate(cases):
            label = f"armed FDOT4 F8A {fa} F8B {fb}" + (" scalar" if vs else "") + \
                (f" VL-{short}" if short else "")
            base = 0x4000 + 0x400 * k
            self.fill(rng, base, fa, fb)
            vl = n - short
            await self.load3(base, vl)
            self.reset_marks()
            await self.lc_arm(label)
            await self.cycles(k % 2)  # moves the issue cycle's bank phase (pipe choice)
            ends = self.ends
            rm = rng.randrange(5)
            scalar = rng.getrandbits(32) if vs else None
            await self.send([E.fdot4(3, 1, 2, fa, fb, rm=rm, scalar=scalar, htag=0x600 + k),
                             E.fdot4(3, 2, 1, fb, fa, rm=rm, htag=0x640 + k),
                             E.fence()])
            await self.drain()
            await self.lc_status(label, C.LC_DONE)
            self.check(self.ends - ends == 1, f"{label}: {self.ends - ends} diagnosed "
                       f"completions in the pipes, expected 1")
            self.passcnt += 1
            steps = -(-vl * 32 // (64 * g.nlanes))  # destination beats up to VL
            await self.lc_result(label, self.result_word(steps), self.passcnt)
            await self.check_quiet(label)
            await self.check_vrf_now(label)

    async def injected(self, rng):
        g = self.g
        n = g.vlen // 32
        bpr = g.vlen // (64 * g.nlanes)
        pipes = set()
        for k, sub in enumerate((0, 1, 0, 1, 1, 0)):
            fa, fb = FORMAT_PAIRS[rng.randrange(4)]
            lane = rng.randrange(g.nlanes)
            label = f"injected FDOT4 F8A {fa} F8B {fb} lane {lane} sub {sub}"
            base = 0x8000 + 0x400 * k
            self.fill(rng, base, fa, fb)
            await self.load3(base)
            self.reset_marks()
            for p in range(g.nfma):
                await self.inject(p, lane, sub)
            await self.lc_arm(label)
            await self.cycles(k % 2)
            self.launch_watch = True  # the next FMA pipe read is the FDOT4's first pass
            self.sb.model.inject_lane_cmp()
            scalar = rng.getrandbits(32) if k % 3 == 2 else None
            await self.send([E.fdot4(3, 1, 2, fa, fb, rm=rng.randrange(5), scalar=scalar,
                                     htag=0x700 + k),
                             E.load(9, base, htag=0x780 + k),  # FLUSHED
                             E.clrtrap(), E.load(3, base + 0x200), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.disarm()
            pipes.add(await self.check_mismatch(label, lane))
            await self.lc_result(label, self.result_word(bpr, pair=lane & ~1, res=1),
                                 self.passcnt)
            self.check_latency(f"LANE_CMP {label}")
            await self.clear()
        self.check(pipes == set(range(g.nfma)),
                   f"FDOT4 lane-compare injections reached pipes {sorted(pipes)} only, "
                   f"not all {g.nfma}")

    async def body(self):
        rng = self.cfg.rng("fdot4_lane_compare")
        self.passcnt = 0
        if not self.start_monitor():
            return
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        await self.armed_clean(rng)
        await self.injected(rng)
