"""Lane-compare diagnostic at the top level (LC_CTRL, LC_STATUS, SAF_INJECT
TARGET 3).

Armed instructions without injection: FP32 (MACC, MUL, ADD, vector-scalar
MSAC, a partial last beat), FP64 (MACC, MUL), FP16 (MACC, vector-scalar
MUL, a partial last beat), BF16 (MACC, ADD) and widening FP16/BF16 to FP32
(MACC, ADD, MUL), each armed by LC_CTRL.ARM right before it, followed at
once by an unarmed FMA that reads its result (forwarding from the diagnosed
instruction's last pass). After arming LC_STATUS reads BUSY and LC_RESULT 0;
after the instruction DONE, with NOT_DIAG for FP64 with one lane (the only
instruction not diagnosed) and never MISMATCH; one diagnosed completion in
the pipes (``pipe_lc_end``) per diagnosed instruction; LC_PASSCNT one more
per diagnosed instruction; LC_RESULT VALID with PASSES = passes per beat
times steps (registers chapter) and PPB 2 (4 for FP16 and BF16), 0 when not
diagnosed; no lane-compare report reaches the safety manager (SAF_SYND,
SAF_CNT(5)), and every response matches the model; the register file is
compared with the model after every armed case (the diagnosed
instruction's results and its dependent's are the model's) and at the end.

Injected mismatch (FP32 and FP16 in every sub-datapath, BF16, FP64 with two
or more lanes): TARGET 3 arms a flip of one result bit of one lane of every
pipe
(the pipe an instruction takes is issue's choice), LC_CTRL.ARM arms the
diagnostic, and the FMA completes MCHECK with cause LANE_CMP, no flags,
element 0 (model); the younger load is FLUSHED until CLRTRAP. LC_STATUS
reads DONE and MISMATCH; exactly one report cycle at the safety manager:
SAF_SYND bit 5, SAF_CNT(5) = 1, SAF_FIRST (VALID, SRC 5, a pipe of the
configuration, LANE the even lane of the injected lane's pair, BLOCK 0:
beat 0, SUB 0: the first pass), fault level 2 on ``fault_level_o`` and
SAF_LEVEL, IRQ_STATUS.FAULT and ``irq_fault_o``; LC_RESULT VALID, all passes
of the instruction, BEAT 0, PAIR the even lane of the injected lane's pair,
PASS 0, RES 1, FLAGS 0; LC_PASSCNT unchanged.

Fault latency, for every injected case: from the cycle the compare sees
the flipped result to ``fault_level_o`` and to ``irq_fault_o``, at most 8
cycles (the requirement). The start is the testbench's own: the flip is
applied at the first pass of the diagnosed instruction reaching C8 (FMA
pipe chapter, Lane-compare diagnostic), which is the first pass of beat 0
of the one FMA sent after arming; that pass is launched in the first cycle
after arming in which an FMA pipe drives a VRF read (C0 of the FMA pipe
chapter's stage map), and the compare runs in its C8, eight cycles later.
The pipes' lane-compare report (``lc_fault``) is not used for the start, so
a late compare-to-report path counts against the limit; the report cycle
is printed beside the figure.

Arming rules: a second LC_CTRL.ARM while armed is ignored (of two FMAs
only the first is diagnosed); a flush while armed (an older load's SLVERR
trap, no FMA taken) keeps BUSY, and the next FMA takes the diagnostic.

An FP64 instruction with one lane, armed with a flip armed too: not
diagnosed (NOT_DIAG), no report, OK against the model. A diagnosed FMA
waiting for a load that traps (SLVERR) is flushed before it completes:
LC_STATUS and LC_RESULT read 0 (no result), LC_PASSCNT is unchanged, the
FMA is FLUSHED (model)."""

import pyuvm

from env.ogv_lc_base import OgvLaneCompareTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E



@pyuvm.test()
class TestLaneCompare(OgvLaneCompareTest):
    # ------------------------------------------------------------ monitors
    # ------------------------------------------------------------ data
    def rand_vals(self, rng, width, n):
        out = []
        for _ in range(n):
            s = rng.getrandbits(1)
            if width == 64:
                out.append((s << 63) | (rng.randrange(1000, 1050) << 52) | rng.getrandbits(52))
            elif width == 32:
                out.append((s << 31) | (rng.randrange(110, 145) << 23) | rng.getrandbits(23))
            else:
                out.append((s << 15) | (rng.randrange(10, 20) << 10) | rng.getrandbits(10))
        return out

    def fill(self, rng, base, width):
        """Three LMUL-1 registers of random normal values at base, +0x100, +0x200."""
        n = self.g.vlen // width
        for k in range(3):
            self.set_memory(base + 0x100 * k, pack(self.rand_vals(rng, width, n), width))

    # ------------------------------------------------------------ registers
    async def lc_result(self, label, want, passcnt):
        """LC_RESULT and LC_PASSCNT against the registers chapter's values."""
        got = await self.reg_read(C.REG_LC_RESULT)
        self.check(got == want, f"{label}: LC_RESULT 0x{got:08x}, expected 0x{want:08x}")
        n = await self.reg_read(C.REG_LC_PASSCNT)
        self.check(n == passcnt, f"{label}: LC_PASSCNT {n}, expected {passcnt}")

    def result_word(self, fmt, widen, steps, beat=0, pair=0, npass=0, res=0, flags=0):
        ppb = 4 if fmt in (C.FP16, C.BF16) and not widen else 2
        return (C.LCR_VALID | (ppb << C.LCR_PPB_LSB) | (flags << C.LCR_FLAGS)
                | (res << C.LCR_RES) | (npass << C.LCR_PASS_LSB) | (pair << C.LCR_PAIR_LSB)
                | (beat << C.LCR_BEAT_LSB) | (ppb * steps))

    async def check_mismatch(self, label, lane):
        await self.lc_status(label, C.LC_DONE | C.LC_MISMATCH)
        return await super().check_mismatch(label, lane)

    # ------------------------------------------------------------ parts
    def diagnosed(self, fmt):
        return fmt != C.FP64 or self.g.nlanes > 1

    async def armed_clean(self, rng):
        g = self.g
        cases = [(C.FP32, C.MACC, None, 0), (C.FP32, C.MUL, None, 0), (C.FP32, C.ADD, None, 0),
                 (C.FP32, C.MSAC, 0x3FC00000, 0), (C.FP32, C.MACC, None, 3),
                 (C.FP64, C.MACC, None, 0), (C.FP64, C.MUL, None, 0),
                 (C.FP16, C.MACC, None, 0), (C.FP16, C.MUL, 0x3E00, 0), (C.FP16, C.MACC, None, 5),
                 (C.BF16, C.MACC, None, 0), (C.BF16, C.ADD, None, 0)]
        for k, (fmt, funct, scalar, short) in enumerate(cases):
            width = C.FMT_WIDTH[fmt]
            label = f"armed {C.FMT_NAMES[fmt]} funct {funct}" + (" scalar" if scalar else "") + \
                (f" VL-{short}" if short else "")
            base = 0x4000 + 0x400 * k
            self.fill(rng, base, width)
            vl = g.vlen // width - short
            await self.send([E.setvl(vl, width, 1), E.load(1, base, sew=width),
                             E.load(2, base + 0x100, sew=width),
                             E.load(3, base + 0x200, sew=width), E.fence()])
            await self.drain()
            self.reset_marks()
            await self.lc_arm(label)
            await self.cycles(k % 2)  # moves the issue cycle's bank phase (pipe choice)
            ends = self.ends
            rm = rng.randrange(5)
            await self.send([E.fma(funct, 3, 1, 2, fmt=fmt, rm=rm, scalar=scalar,
                                   htag=0x600 + k),
                             E.fma(C.MACC, 4, 3, 2, fmt=fmt, rm=rm, htag=0x640 + k),
                             E.fence()])
            await self.drain()
            want = C.LC_DONE | (0 if self.diagnosed(fmt) else C.LC_NOT_DIAG)
            await self.lc_status(label, want)
            n = 1 if self.diagnosed(fmt) else 0
            self.check(self.ends - ends == n, f"{label}: {self.ends - ends} diagnosed "
                       f"completions in the pipes, expected {n}")
            self.passcnt += n
            steps = -(-vl * width // (64 * g.nlanes))  # destination beats up to VL
            await self.lc_result(label, self.result_word(fmt, 0, steps) if n else 0,
                                 self.passcnt)
            await self.check_quiet(label)
            # the diagnosed result and its dependent, before the next case
            # overwrites them
            await self.check_vrf_now(label)

    async def armed_widen(self, rng):
        """Widening FP16 and BF16 (FP32 results, two destination registers)."""
        g = self.g
        n16, n32 = g.vlen // 16, 2 * g.vlen // 32
        for k, (fmt, funct) in enumerate(((C.FP16, C.MACC), (C.BF16, C.ADD), (C.FP16, C.MUL))):
            label = f"armed widening {C.FMT_NAMES[fmt]} funct {funct}"
            base = 0x6000 + 0x400 * k
            self.set_memory(base, pack(self.rand_vals(rng, 16, n16), 16))
            self.set_memory(base + 0x100, pack(self.rand_vals(rng, 16, n16), 16))
            self.set_memory(base + 0x200, pack(self.rand_vals(rng, 32, n32), 32))
            await self.send([E.setvl(n32, 32, 2), E.load(16, base + 0x200, sew=32),
                             E.setvl(n16, 16, 1), E.load(13, base, sew=16),
                             E.load(14, base + 0x100, sew=16), E.fence()])
            await self.drain()
            self.reset_marks()
            await self.lc_arm(label)
            await self.cycles(k % 2)
            ends = self.ends
            await self.send([E.fma(funct, 16, 13, 14, fmt=fmt, widen=1, htag=0x680 + k),
                             E.fma(C.MACC, 16, 13, 14, fmt=fmt, widen=1, htag=0x690 + k),
                             E.fence()])
            await self.drain()
            await self.lc_status(label, C.LC_DONE)
            self.check(self.ends - ends == 1, f"{label}: {self.ends - ends} diagnosed "
                       f"completions in the pipes, expected 1")
            self.passcnt += 1
            # steps of a widening instruction: two per source beat
            await self.lc_result(label, self.result_word(fmt, 1, 2 * self.bpr), self.passcnt)
            await self.check_quiet(label)
            await self.check_vrf_now(label)

    async def flushed(self):
        """The diagnosed FMA waits for a load that traps (SLVERR): the flush ends
        the diagnostic with no result (BUSY and DONE 0); the FMA is FLUSHED."""
        g = self.g
        label = "diagnosed FMA flushed before completion"
        self.set_memory(0xD000, pack(self.rand_vals(self.cfg.rng("lc_flush"), 32,
                                                    g.vlen // 32), 32))
        self.set_read_error(0xD000, C.RESP_SLVERR)
        await self.send([E.setvl(g.vlen // 32, 32, 1), E.fence()])
        await self.drain()
        self.reset_marks()
        await self.lc_arm(label)
        await self.send([E.load(20, 0xD000, htag=0x7F8),  # TRAP LOAD_SLVERR
                         E.fma(C.MACC, 21, 20, 20, htag=0x7F9),  # FLUSHED
                         E.clrtrap(), E.fence()])
        await self.drain()
        await self.lc_status(label, 0)
        await self.lc_result(label, 0, self.passcnt)
        await self.check_quiet(label)

    async def arm_rules(self, rng):
        """A second arming write while armed is ignored (one diagnosed FMA of
        two); a flush while armed (an older load traps, no FMA in between)
        keeps the diagnostic armed for the next FMA."""
        g = self.g
        n = g.vlen // 32
        label = "armed twice"
        self.fill(rng, 0xA000, 32)
        await self.send([E.setvl(n, 32, 1), E.load(1, 0xA000), E.load(2, 0xA100),
                         E.load(3, 0xA200), E.fence()])
        await self.drain()
        self.reset_marks()
        await self.lc_arm(label)
        await self.reg_write(C.REG_LC_CTRL, C.LC_ARM)
        ends = self.ends
        await self.send([E.fma(C.MACC, 3, 1, 2, htag=0x6C0), E.fma(C.MACC, 3, 1, 2, htag=0x6C1),
                         E.fence()])
        await self.drain()
        await self.lc_status(label, C.LC_DONE)
        self.check(self.ends - ends == 1, f"{label}: {self.ends - ends} diagnosed "
                   f"completions, expected 1")
        self.passcnt += 1
        await self.lc_result(label, self.result_word(C.FP32, 0, self.bpr), self.passcnt)
        await self.check_quiet(label)
        label = "flush while armed"
        self.set_memory(0xD400, pack(self.rand_vals(rng, 32, n), 32))
        self.set_read_error(0xD400, C.RESP_SLVERR)
        await self.lc_arm(label)
        await self.send([E.load(20, 0xD400, htag=0x6C2), E.clrtrap(), E.fence()])  # TRAP
        await self.drain()
        await self.lc_status(label, C.LC_BUSY)
        ends = self.ends
        await self.send([E.fma(C.MUL, 4, 1, 2, htag=0x6C3), E.fence()])
        await self.drain()
        await self.lc_status(label, C.LC_DONE)
        self.check(self.ends - ends == 1, f"{label}: {self.ends - ends} diagnosed "
                   f"completions, expected 1")
        self.passcnt += 1
        await self.lc_result(label, self.result_word(C.FP32, 0, self.bpr), self.passcnt)
        await self.check_quiet(label)

    async def injected(self, rng):
        g = self.g
        cases = [(C.FP32, sub) for sub in (0, 1)] * 2
        cases += [(C.FP16, 0), (C.FP16, 1), (C.BF16, rng.randrange(2))]
        if g.nlanes > 1:
            cases += [(C.FP64, 0), (C.FP64, 0)]
        pipes = set()
        for k, (fmt, sub) in enumerate(cases):
            width = C.FMT_WIDTH[fmt]
            lane = rng.randrange(g.nlanes)
            label = f"injected {C.FMT_NAMES[fmt]} lane {lane} sub {sub}"
            base = 0x8000 + 0x400 * k
            self.fill(rng, base, width)
            await self.send([E.setvl(g.vlen // width, width, 1), E.load(5, base, sew=width),
                             E.load(6, base + 0x100, sew=width),
                             E.load(7, base + 0x200, sew=width), E.fence()])
            await self.drain()
            self.reset_marks()
            for p in range(g.nfma):
                await self.inject(p, lane, sub)
            await self.lc_arm(label)
            await self.cycles(k % 2)
            self.launch_watch = True  # the next FMA pipe read is the FMA's first pass
            self.sb.model.inject_lane_cmp()
            await self.send([E.fma(C.MACC, 7, 5, 6, fmt=fmt, htag=0x700 + k),
                             E.load(9, base, sew=width, htag=0x780 + k),  # FLUSHED
                             E.clrtrap(), E.load(7, base + 0x200, sew=width), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.disarm()
            pipes.add(await self.check_mismatch(label, lane))
            await self.lc_result(label, self.result_word(fmt, 0, self.bpr, pair=lane & ~1, res=1),
                                 self.passcnt)
            self.check_latency(f"LANE_CMP {label}")
            await self.clear()
        self.logger.info(f"lane-compare injections reported by pipes {sorted(pipes)}")
        self.check(pipes == set(range(g.nfma)),
                   f"lane-compare injections reached pipes {sorted(pipes)} only, "
                   f"not all {g.nfma}")

    async def fp64_one_lane(self, rng):
        """One lane: FP64 is not diagnosed, an armed flip finds no pass."""
        g = self.g
        label = "FP64 with one lane"
        self.fill(rng, 0xC000, 64)
        await self.send([E.setvl(g.vlen // 64, 64, 1), E.load(10, 0xC000, sew=64),
                         E.load(11, 0xC100, sew=64), E.load(12, 0xC200, sew=64), E.fence()])
        await self.drain()
        self.reset_marks()
        await self.inject(0, 0, 0)
        await self.lc_arm(label)
        await self.send([E.fma(C.MACC, 12, 10, 11, fmt=C.FP64, htag=0x7F0), E.fence()])
        await self.drain()
        await self.lc_status(label, C.LC_DONE | C.LC_NOT_DIAG)
        await self.lc_result(label, 0, self.passcnt)
        await self.check_quiet(label)
        await self.disarm()

    async def body(self):
        rng = self.cfg.rng("lane_compare")
        self.passcnt = 0  # clean diagnostics (LC_PASSCNT)
        self.bpr = self.g.vlen // (64 * self.g.nlanes)  # beats per register
        if not self.start_monitor():
            return
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        st = await self.reg_read(C.REG_LC_STATUS)
        self.check(st == 0, f"LC_STATUS 0x{st:x} after reset, expected 0")
        await self.armed_clean(rng)
        await self.armed_widen(rng)
        await self.arm_rules(rng)
        await self.injected(rng)
        if self.g.nlanes == 1:
            await self.fp64_one_lane(rng)
        await self.flushed()
        self.logger.info(f"diagnosed completions {self.ends}, pipes {sorted(self.end_pipes)}")
