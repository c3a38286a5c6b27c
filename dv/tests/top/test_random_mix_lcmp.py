"""Random command mix with the lane-compare diagnostic armed at random points
(dv/env/ogv_mix_base.py for the mix, dv/env/ogv_lc_base.py for the monitor,
the register accesses and the safety checks; registers chapter, LC_CTRL,
LC_STATUS, LC_PASSCNT, LC_RESULT, Error injection and Lane-compare
diagnostic; FMA pipe chapter, Lane-compare diagnostic).

The mix is that of the random-mix tests (OGV_ITER commands: loads, stores,
gathers, scatters, FMAs of the current SEW, DIV and MISC commands when the
build has the units, configuration commands, random back-pressure), every
trap enable zero, plus widening FP16/BF16 FMAs (about one FMA draw in three
at SEW 16 and LMUL 4 or less). One FMA command in five becomes a target: the
diagnostic is armed (LC_CTRL.ARM) at a random point between the FMA command
before it and the target, so the commands in between (loads, stores, DIV,
MISC, configuration) run while it is armed, and the target is the next
FMA-pipe instruction. Before arming, the test waits until the FMA command
before the arming point has been allocated at issue (``alloc`` handshake,
counted from reset: every command allocates once, in program order), so
that no older FMA instruction can take the diagnostic, and until the last
diagnostic has been checked; older commands, FMAs among them, may still be
in flight (the log counts the armings with older responses outstanding),
and the commands behind the target follow without a pause. The registers
of a diagnostic are read once the target has responded (its OK response
is not suppressed), while the commands behind it go on up to a random hold
point before the next arming; the commands from the hold point to the
next target are sent once that check is done, so that they are still in
flight when the next arming follows.

Expected values (registers chapter): after arming LC_STATUS BUSY and
LC_RESULT 0; once the target has completed, for a diagnosable target
(every FMA instruction but FP64 with one lane) LC_STATUS DONE, LC_PASSCNT
one more (its expected count is kept across the test; a few times it is
cleared by a write), LC_RESULT VALID, PPB 2 (4 for FP16 and BF16 that do
not widen), PASSES = PPB x steps (steps: the destination beats; a widening
instruction twice its source beats; VL 0 one step), no mismatch fields;
one diagnosed completion in the pipes (``pipe_lc_end``); no lane-compare
report at the safety manager (SAF_SYND, SAF_CNT(5), ``lc_fault``). FP64
with one lane: DONE and NOT_DIAG, LC_PASSCNT unchanged, LC_RESULT 0, no
diagnosed completion. Right behind a diagnosable target without an
injection its whole destination group is stored to an area of its own
(SETVL at SEW 64 over the group, a store, the mix's configuration again),
so the end-of-test memory comparison checks the diagnosed instruction's
register contents, tail included, against the model.

Injected mismatches: about one diagnosable target in four gets a SAF_INJECT
TARGET 3 flip (a random lane and sub-datapath, armed in every pipe, as
issue chooses the pipe) written before the arming; the model is told
(inject_lane_cmp) and expects MCHECK with cause LANE_CMP, no flags, element
0. A load behind the target is FLUSHED, a CLRTRAP follows, and the
destination group is loaded again (its contents are unspecified after a
machine check). After the target: LC_STATUS DONE and MISMATCH, LC_PASSCNT
unchanged, LC_RESULT VALID, PASSES and PPB as above, BEAT 0, PAIR the even
lane of the injected lane's pair, PASS 0, RES 1, FLAGS 0 (the flip lands on
the first pass of beat 0), one diagnosed completion, and exactly one
report at the safety manager: SAF_SYND bit 5, SAF_CNT(5) = 1, SAF_FIRST
(source 5, the pair's even lane, beat 0, first pass, a pipe of the
configuration), fault level 2, IRQ_STATUS.FAULT and ``irq_fault_o``; then
the other pipes' flips are replaced by a write that injects nothing, and the
source is cleared (level 0). A flip armed before an FP64 target with one
lane finds no diagnosed pass: NOT_DIAG, no report, the target OK.

Every response and flag is checked against the model by the scoreboard, the
end-of-test register dump and memory image against the model's, so the
diagnostic's effect on the other instructions is checked as well. The
fault latency is not measured here (the lane-compare tests do it)."""

import copy

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_fault_mon import sig_val
from env.ogv_lc_base import OgvLaneCompareTest
from env.ogv_mix_base import OgvMixBase
from env.ogv_stim import rand_fp
from model import consts as C
from model import encode as E

P_WIDEN = 0.3  # an FMA draw at SEW 16 and LMUL <= 4 widens
P_TARGET = 0.2  # an FMA command of the mix is a diagnostic's target
P_INJECT = 0.25  # a diagnosable target gets a flip
P_CNT_CLEAR = 0.1  # LC_PASSCNT cleared after a diagnostic's check
STORE_AREA, STORE_STEP, STORE_SLOTS = 0x31000, 0x200, 104  # below the check area
REWRITE = 0x4000  # operand pool data that reload a machine-checked group
HTAG = 0xB000  # host tags of the frames the test adds to the mix
SUPP_BIT = 1 << 32
RMS = (0, 1, 2, 3, 4, 7)
HOLD = "hold"  # plan entry (HOLD, Diag): send what came before, wait for the last
# check, prepare the next diagnostic


class Diag:
    """One diagnostic: the target's shape, the expected register values."""

    def __init__(self, k, frame, shadow, g, inject, lane, sub):
        w = frame[0]
        self.k = k
        self.fmt, self.widen = (w >> 28) & 3, (w >> 31) & 1
        self.vl, self.sew, self.lmul = shadow.vl, shadow.sew, shadow.lmul
        self.dest = shadow.dest_group(frame)
        self.diag = self.fmt != C.FP64 or g.nlanes > 1
        self.inject, self.lane, self.sub = inject, lane, sub
        self.mismatch = inject and self.diag
        small = self.fmt in (C.FP16, C.BF16) and not self.widen
        self.ppb = 4 if small else 2
        src_beats = -(-self.vl * self.sew // (64 * g.nlanes))
        steps = 1 if self.vl == 0 else src_beats * (2 if self.widen else 1)
        self.passes = self.ppb * steps
        self.wait_seq = None  # sequence number of the FMA command before the arming
        self.inflight = self.fma_inflight = 0  # responses outstanding after the arming
        self.offset = self.seq = 0  # frames from the arming to the target; its number
        self.label = (f"diagnostic {k}: {C.FMT_NAMES[self.fmt]}"
                      + (" widening" if self.widen else "")
                      + (" vector-scalar" if (w >> 30) & 1 else "")
                      + f" funct {(w >> 4) & 0x3F} VL {self.vl} LMUL {self.lmul}"
                      + (f", flip lane {lane} sub {sub}" if inject else ""))

    def result_word(self):
        """LC_RESULT of the registers chapter once the target completed."""
        if not self.diag:
            return 0
        word = C.LCR_VALID | (self.ppb << C.LCR_PPB_LSB) | self.passes
        if self.mismatch:
            word |= (1 << C.LCR_RES) | ((self.lane & ~1) << C.LCR_PAIR_LSB)
        return word

    def status(self):
        if not self.diag:
            return C.LC_DONE | C.LC_NOT_DIAG
        return C.LC_DONE | (C.LC_MISMATCH if self.mismatch else 0)


@pyuvm.test()
class TestRandomMixLcmp(OgvMixBase, OgvLaneCompareTest):
    TRAP_ENABLES = (0,)

    def configure(self, cfg):
        super().configure(cfg)
        cfg.units = cfg.units | {"DIV", "MISC"}

    # ------------------------------------------------------------ stimulus
    def fma_frame(self, rng, fmt, sew, lmul, n, supp):
        if sew != 16 or lmul > 4 or rng.random() >= P_WIDEN:
            return super().fma_frame(rng, fmt, sew, lmul, n, supp)
        # widening: a destination group of 2 x LMUL registers that no source overlaps
        vd = rng.randrange(0, 32, 2 * lmul)
        srcs = [r for r in range(0, 32, lmul) if r + lmul <= vd or r >= vd + 2 * lmul]
        scalar = rand_fp(fmt, rng) if rng.random() < 0.3 else None
        return E.fma(rng.randrange(C.NMSAC + 1), vd, rng.choice(srcs), rng.choice(srcs),
                     fmt=fmt, rm=rng.choice(RMS), scalar=scalar, widen=1, htag=n, supp=supp)

    def group_frames(self, d, op, addr, htag):
        """Frames that store (or load) the whole destination group of d at
        SEW 64, then set the mix's configuration again."""
        reg, nregs = d.dest
        return [E.setvl(nregs * self.g.vlen // 64, 64, nregs, htag=htag),
                op(reg, addr, sew=64, htag=htag + 1),
                E.setvl(d.vl, d.sew, d.lmul, htag=htag + 2)]

    def plan(self):
        """The mix as a list of frames and Diag markers (arm before the next
        frame), with the frames added behind each target."""
        chunks = self.mix_chunks()
        self.check(len(chunks) == 1, f"the mix took {len(chunks) - 1} traps without trap "
                                     f"enables")
        frames = [f for c, _ in chunks for f in c]
        rng = self.cfg.rng("lcmp")
        fmas = [i for i, f in enumerate(frames) if f[0] & 0xF == C.CLS_FMA]
        arm_at = {}
        prev = -1
        for i in fmas:
            if rng.random() < P_TARGET:
                arm_at[rng.randint(prev + 1, i)] = i
            prev = i
        shadow = copy.deepcopy(self.sb.model)
        out, diags, holds, prev_end = [], [], [], 0
        for i, f in enumerate(frames):
            if i in arm_at:
                # the frames from a random point to the arming (all of them one
                # time in two) wait for the last diagnostic's check, so that
                # they are in flight at arming
                hold = prev_end if rng.random() < 0.5 else rng.randint(prev_end, len(out))
                out.append(None)  # the marker, filled in at the target
                marker = len(out) - 1
            if i not in arm_at.values():
                out.append(f)
                shadow.execute(f)
                continue
            self.check(not shadow.trapped, f"mix frame {i}: a target in the trapped state")
            k = len(diags)
            # FP64 with one lane: a flip that finds no diagnosed pass, one time in two
            undiag = (f[0] >> 28) & 3 == C.FP64 and self.g.nlanes == 1
            inject = rng.random() < (0.5 if undiag else P_INJECT)
            d = Diag(k, f, shadow, self.g, inject, rng.randrange(self.g.nlanes), rng.randrange(2))
            d.offset = len(out) - marker - 1  # frames between the arming and the target
            out[marker] = d
            holds.append((hold, d))
            diags.append(d)
            out.append([f[0] & ~SUPP_BIT] + f[1:])  # its response tells that it completed
            if d.mismatch:
                shadow.inject_lane_cmp()
            shadow.execute(f)
            ht = HTAG + 8 * k
            if d.mismatch:
                extra = [E.load(d.dest[0], REWRITE, sew=d.sew, htag=ht),  # FLUSHED
                         E.clrtrap(htag=ht + 1)]
                extra += self.group_frames(d, E.load, REWRITE + 0x200 * (k % 8), ht + 2)
            else:
                slot = STORE_AREA + STORE_STEP * (k % STORE_SLOTS)
                extra = self.group_frames(d, E.store, slot, ht + 2)
            for x in extra:
                shadow.execute(x)
            out += extra
            prev_end = len(out)
            self.check(not shadow.trapped, f"{d.label}: trapped after the frames behind it")
        for h, d in reversed(holds):
            out.insert(h, (HOLD, d))
        return out, diags

    # ------------------------------------------------------------ diagnostics
    async def count_allocs(self, alloc):
        """Allocations at issue (every command allocates once, in program
        order: scoreboard and issue chapter, Issue), counted from reset."""
        while True:
            await RisingEdge(self.dut.clk)
            if sig_val(alloc.valid) == 1 and sig_val(alloc.ready) == 1:
                self.allocs += 1

    async def wait_until(self, cond):
        async def wait():
            while not cond():
                await self.cycles(1)
        await self.guarded(wait())

    async def checked(self):
        """Wait for the check of the last diagnostic (re-raising its error)."""
        if self.checking is not None:
            await self.wait_until(self.checking.done)
            self.checking.result()
            self.checking = None

    async def prepare(self, d):
        """At d's hold point: once the last diagnostic has been checked (its
        flips replaced), the marks cleared and d's flips written (a flip acts
        only on a diagnosed pass, and nothing is armed until d's arming)."""
        await self.checked()
        self.reset_marks()
        self.ends0 = self.ends
        if d.inject:
            for p in range(self.g.nfma):
                await self.inject(p, d.lane, d.sub)

    async def arm(self, d):
        """Arm once the FMA command before the arming point has issued (then
        no older FMA instruction can take the diagnostic: an FMA uop enters
        its pipe queue at most one cycle after its allocation, and the arming
        write takes several cycles to reach the core domain); prepare() has
        run at the hold point before it."""
        if d.wait_seq is not None:
            await self.wait_until(lambda: self.allocs > d.wait_seq)
        await self.lc_arm(d.label)
        if d.mismatch:
            self.sb.model.inject_lane_cmp()
        self.counts["armed"] += 1
        # older commands still without their response when the target follows
        d.inflight = self.sb.outstanding()
        d.fma_inflight = len(self.sb.pending_seq & self.fma_seqs)
        self.counts["armed with older responses outstanding"] += int(d.inflight > 0)
        self.counts["armed with older FMA responses outstanding"] += int(d.fma_inflight > 0)
        self.checking = cocotb.start_soon(self.outcome(d))

    async def outcome(self, d):
        """LC_STATUS, LC_PASSCNT, LC_RESULT, the diagnosed completions and
        the safety registers once the target of d has responded (the frames
        behind it go on meanwhile; none of them is armed)."""
        label = d.label
        while self.sb.model.seq <= d.seq or d.seq in self.sb.pending_seq:
            await self.cycles(1)
        if d.diag and not d.mismatch:
            self.passcnt = min(self.passcnt + 1, 0xFFFF)
        await self.lc_status(label, d.status())
        n = await self.reg_read(C.REG_LC_PASSCNT)
        self.check(n == self.passcnt, f"{label}: LC_PASSCNT {n}, expected {self.passcnt}")
        res = await self.reg_read(C.REG_LC_RESULT)
        want = d.result_word()
        self.check(res == want, f"{label}: LC_RESULT 0x{res:08x}, expected 0x{want:08x}")
        ends = self.ends - self.ends0
        self.check(ends == int(d.diag), f"{label}: {ends} diagnosed completions in the "
                                        f"pipes, expected {int(d.diag)}")
        if d.inject:
            await self.disarm()
        if d.mismatch:
            await self.check_mismatch(label, d.lane)
            await self.clear()
            self.counts["mismatch"] += 1
        else:
            await self.check_quiet(label)
            self.counts["clean" if d.diag else "not diagnosed"] += 1
        self.logger.info(f"{label}: LC_STATUS 0x{d.status():x}, LC_RESULT 0x{want:08x}; "
                         f"{d.inflight} older responses outstanding at arming, "
                         f"{d.fma_inflight} of FMAs")
        if self.rng_cnt.random() < P_CNT_CLEAR:
            await self.reg_write(C.REG_LC_PASSCNT, 0)
            self.passcnt = 0

    # ------------------------------------------------------------ body
    async def body(self):
        try:
            alloc = self.dut.alloc
            alloc.valid, alloc.ready  # noqa: B018 (visibility)
        except AttributeError as exc:
            self.fail(f"cannot run: the allocation handshake alloc of ogv_top is not "
                      f"visible ({exc})")
            return
        if not self.start_monitor():
            return
        self.allocs = 0
        cocotb.start_soon(self.count_allocs(alloc))
        self.checking = None
        self.passcnt = 0
        self.rng_cnt = self.cfg.rng("lc_passcnt")
        self.fma_seqs = set()
        self.counts = dict.fromkeys(("armed", "armed with older responses outstanding",
                                     "armed with older FMA responses outstanding", "clean",
                                     "mismatch", "not diagnosed"), 0)
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        st = await self.reg_read(C.REG_LC_STATUS)
        self.check(st == 0, f"LC_STATUS 0x{st:x} after reset, expected 0")
        plan, diags = self.plan()
        nfr = sum(1 for x in plan if isinstance(x, list))
        self.logger.info(f"mix with the lane-compare diagnostic: {nfr} frames, "
                         f"{len(diags)} diagnostics, "
                         f"{sum(d.mismatch for d in diags)} injected mismatches")
        sent, buf, last_fma_seq = 0, [], None
        for x in plan:
            if isinstance(x, tuple):
                await self.send(buf)
                sent += len(buf)
                buf = []
                await self.prepare(x[1])
                continue
            if not isinstance(x, Diag):
                if x[0] & 0xF == C.CLS_FMA:
                    last_fma_seq = sent + len(buf)
                    self.fma_seqs.add(last_fma_seq)
                buf.append(x)
                continue
            await self.send(buf)
            sent += len(buf)
            buf = []
            if not self.check(self.sb.model.seq == sent & 0xFFFF,
                              f"cannot run: the model's sequence number "
                              f"{self.sb.model.seq} is not the {sent} frames sent"):
                return
            x.wait_seq, x.seq = last_fma_seq, sent + x.offset
            await self.arm(x)
        await self.send(buf)
        await self.drain()
        sent += len(buf)
        await self.checked()
        self.check(self.allocs == sent, f"cannot run: {self.allocs} allocations counted for "
                                        f"{sent} commands (the arming points rely on them)")
        self.logger.info(f"lane-compare diagnostics: {self.counts}, diagnosed completions "
                         f"{self.ends}, pipes {sorted(self.end_pipes)}")
        self.check(self.counts["armed"] == len(diags) == sum(self.counts[k] for k in (
            "clean", "mismatch", "not diagnosed")),
            f"diagnostics: {len(diags)} planned, counts {self.counts}")
