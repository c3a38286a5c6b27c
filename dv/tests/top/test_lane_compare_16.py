"""Lane-compare diagnostic of FP16 and BF16 instructions and the result
registers (FMA pipe chapter, Lane-compare diagnostic; registers chapter,
LC_PASSCNT, LC_RESULT and Lane-compare diagnostic).

Armed without injection: FP16 and BF16 MACC, MUL, ADD, a vector-scalar MSAC
and a partial last beat, each armed by LC_CTRL.ARM right before it and
followed at once by an unarmed FMA that reads its result; an FP32 MACC and
a widening FP16 MACC for the 32-bit pass count. After each: LC_STATUS DONE
(no NOT_DIAG, no MISMATCH), one diagnosed completion in the pipes
(``pipe_lc_end``), no lane-compare report (SAF_SYND, SAF_CNT(5)),
LC_PASSCNT one more than before, LC_RESULT VALID with PASSES = passes per
beat x steps (4 for FP16 and BF16, 2 for FP32 and widening; steps = the
destination beats, twice the source beats for widening) and PPB the passes
per beat, BEAT, PAIR, PASS, RES and FLAGS 0; every response and the final
register file match the model.

Injected mismatch (FP16 and BF16, SUB 0 and 1, a random lane, the flip
armed in every pipe): the FMA completes MCHECK with cause LANE_CMP, no
flags, element 0 (model); the younger load is FLUSHED until CLRTRAP.
LC_STATUS DONE and MISMATCH, LC_PASSCNT unchanged, LC_RESULT VALID, PASSES
and PPB as above, BEAT 0, PAIR the even lane of the injected lane's pair (0
with one lane), PASS 0 and RES 1 (the flip lands on the first pass of beat
0, the first diagnosed pass at C8), FLAGS 0 (a result bit is flipped, not a
flag); one report cycle at the safety manager: SAF_SYND bit 5, SAF_CNT(5) =
1, SAF_FIRST (VALID, SRC 5, a pipe of the configuration, LANE the pair's
even lane, BLOCK 0, SUB 0), fault level 2, IRQ_STATUS.FAULT and
``irq_fault_o``. Fault latency from the stimulus: the first FMA-pipe VRF
read after arming launches the first pass of beat 0, compared at its C8
eight cycles later; from there to ``fault_level_o`` and ``irq_fault_o`` at
most 8 cycles (the requirement).

A diagnosed FP16 FMA flushed before it completes (it waits for a load that
traps with SLVERR): LC_STATUS 0, LC_RESULT 0, LC_PASSCNT unchanged. With one
lane an FP64 FMA taken while armed: LC_STATUS DONE and NOT_DIAG, LC_RESULT
0, LC_PASSCNT unchanged. A write of LC_PASSCNT clears it."""

import pyuvm

from env.ogv_lc_base import OgvLaneCompareTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

# registers chapter: the LC_RESULT fields
RESULT_FIELDS = {"passes": (0, 8), "beat": (8, 4), "pair": (12, 3), "pass": (16, 2),
                 "res": (18, 1), "flags": (19, 1), "ppb": (20, 3), "valid": (31, 1)}
BF16_ONE = 0x3F80


def result_fields(word):
    return {k: (word >> lsb) & ((1 << w) - 1) for k, (lsb, w) in RESULT_FIELDS.items()}


@pyuvm.test()
class TestLaneCompare16(OgvLaneCompareTest):
    # ------------------------------------------------------------ monitors
    # ------------------------------------------------------------ data
    def rand_vals(self, rng, fmt, n):
        out = []
        for _ in range(n):
            s = rng.getrandbits(1)
            if fmt == C.FP16:
                out.append((s << 15) | (rng.randrange(10, 20) << 10) | rng.getrandbits(10))
            elif fmt == C.BF16:
                out.append((s << 15) | (rng.randrange(110, 145) << 7) | rng.getrandbits(7))
            else:
                out.append((s << 31) | (rng.randrange(110, 145) << 23) | rng.getrandbits(23))
        return out

    def steps(self, vl, width, widen):
        """Destination beat steps of an LMUL 1 instruction (widening: twice
        the source beats); a VL of 0 is one step."""
        bits = self.g.beat_bytes * 8
        src_beats = max(1, -(-vl * width // bits))
        return 2 * src_beats if widen else src_beats

    # ------------------------------------------------------------ registers
    async def check_regs(self, label, status, passcnt, result):
        """LC_STATUS, LC_PASSCNT and LC_RESULT (a dict of fields, or 0)."""
        st = await self.reg_read(C.REG_LC_STATUS)
        self.check(st == status, f"{label}: LC_STATUS 0x{st:x}, expected 0x{status:x}")
        n = await self.reg_read(C.REG_LC_PASSCNT)
        self.check(n == passcnt, f"{label}: LC_PASSCNT {n}, expected {passcnt}")
        word = await self.reg_read(C.REG_LC_RESULT)
        if result == 0:
            self.check(word == 0, f"{label}: LC_RESULT 0x{word:08x}, expected 0")
            return
        got = result_fields(word)
        bad = {k: (got[k], v) for k, v in result.items() if got[k] != v}
        self.check(not bad, f"{label}: LC_RESULT 0x{word:08x}: (got, expected) {bad}")
        rest = word & ~sum(((1 << w) - 1) << lsb for lsb, w in RESULT_FIELDS.values())
        self.check(rest == 0, f"{label}: LC_RESULT 0x{word:08x} has reserved bits set")

    # ------------------------------------------------------------ parts
    async def load3(self, rng, base, fmt, widen=False):
        """v1, v2 (sources, 16-bit when widening) and v3 (addend group)."""
        g = self.g
        w = 16 if widen else C.FMT_WIDTH[fmt]
        n = g.vlen // w
        for k in range(2):
            self.set_memory(base + 0x100 * k, pack(self.rand_vals(rng, fmt, n), w))
        frames = [E.setvl(n, w, 1), E.load(1, base, sew=w), E.load(2, base + 0x100, sew=w)]
        if widen:
            self.set_memory(base + 0x200, pack(self.rand_vals(rng, C.FP32, n), 32))
            frames = [E.setvl(n, 32, 2), E.load(4, base + 0x200, sew=32)] + frames
        else:
            self.set_memory(base + 0x200, pack(self.rand_vals(rng, fmt, n), w))
            frames.append(E.load(3, base + 0x200, sew=w))
        await self.send(frames + [E.fence()])
        await self.drain()
        return n

    async def armed_clean(self, rng):
        cases = [(C.FP16, C.MACC, None, 0, False), (C.BF16, C.MACC, None, 0, False),
                 (C.FP16, C.MUL, None, 0, False), (C.BF16, C.MUL, None, 0, False),
                 (C.FP16, C.ADD, None, 0, False), (C.BF16, C.ADD, None, 0, False),
                 (C.FP16, C.MSAC, 0x3E00, 0, False), (C.BF16, C.MSAC, BF16_ONE, 0, False),
                 (C.FP16, C.MACC, None, 3, False), (C.BF16, C.MACC, None, 5, False),
                 (C.FP32, C.MACC, None, 0, False), (C.FP16, C.MACC, None, 0, True)]
        passcnt = await self.reg_read(C.REG_LC_PASSCNT)
        for k, (fmt, funct, scalar, short, widen) in enumerate(cases):
            label = (f"armed {C.FMT_NAMES[fmt]} funct {funct}" + (" scalar" if scalar else "")
                     + (f" VL-{short}" if short else "") + (" widening" if widen else ""))
            n = await self.load3(rng, 0x4000 + 0x400 * k, fmt, widen)
            vl = n - short
            width = 16 if widen else C.FMT_WIDTH[fmt]
            self.reset_marks()
            await self.lc_arm(label)
            await self.cycles(k % 2)  # moves the issue cycle's bank phase (pipe choice)
            ends = self.ends
            rm = rng.randrange(5)
            vd = 4 if widen else 3
            frames = [E.setvl(vl, width, 1)] if short else []
            frames += [E.fma(funct, vd, 1, 2, fmt=fmt, rm=rm, scalar=scalar, widen=int(widen),
                             htag=0x600 + k),
                       E.fma(C.MACC, vd, 1, 2, fmt=fmt, rm=rm, widen=int(widen),
                             htag=0x640 + k),
                       E.fence()]
            await self.send(frames)
            await self.drain()
            ppb = 4 if fmt in (C.FP16, C.BF16) and not widen else 2
            passcnt = min(passcnt + 1, 0xFFFF)
            await self.check_regs(label, C.LC_DONE, passcnt,
                                  {"valid": 1, "passes": ppb * self.steps(vl, width, widen),
                                   "ppb": ppb, "beat": 0, "pair": 0, "pass": 0, "res": 0,
                                   "flags": 0})
            self.check(self.ends - ends == 1, f"{label}: {self.ends - ends} diagnosed "
                       f"completions in the pipes, expected 1")
            await self.check_quiet(label)

    async def injected(self, rng):
        g = self.g
        cases = [(fmt, sub) for fmt in (C.FP16, C.BF16) for sub in (0, 1)] * 2
        pipes = set()
        for k, (fmt, sub) in enumerate(cases):
            lane = rng.randrange(g.nlanes)
            label = f"injected {C.FMT_NAMES[fmt]} lane {lane} sub {sub}"
            base = 0x8000 + 0x400 * k
            n = await self.load3(rng, base, fmt)
            passcnt = await self.reg_read(C.REG_LC_PASSCNT)
            self.reset_marks()
            for p in range(g.nfma):
                await self.inject(p, lane, sub)
            await self.lc_arm(label)
            await self.cycles(k % 2)
            self.launch_watch = True  # the next FMA pipe read is the FMA's first pass
            self.sb.model.inject_lane_cmp()
            await self.send([E.fma(C.MACC, 3, 1, 2, fmt=fmt, htag=0x700 + k),
                             E.load(9, base, sew=16, htag=0x780 + k),  # FLUSHED
                             E.clrtrap(), E.load(3, base + 0x200, sew=16), E.fence()])
            await self.drain()
            await self.cycles(10)
            await self.disarm()
            await self.check_regs(label, C.LC_DONE | C.LC_MISMATCH, passcnt,
                                  {"valid": 1, "passes": 4 * self.steps(n, 16, False),
                                   "ppb": 4, "beat": 0, "pair": lane & ~1, "pass": 0,
                                   "res": 1, "flags": 0})
            await self.check_mismatch(label, lane)
            pipes.add((await self.reg_read(C.REG_SAF_FIRST) >> C.SAF_PIPE_LSB) & 3)
            self.check_latency(f"LANE_CMP {label}")
            await self.clear()
        self.logger.info(f"16-bit lane-compare injections reported by pipes {sorted(pipes)}")
        self.check(pipes == set(range(g.nfma)),
                   f"16-bit lane-compare injections reached pipes {sorted(pipes)} only, "
                   f"not all {g.nfma}")

    async def flushed(self, rng):
        g = self.g
        label = "diagnosed FP16 FMA flushed before completion"
        n = g.vlen // 16
        self.set_memory(0xD000, pack(self.rand_vals(rng, C.FP16, n), 16))
        self.set_read_error(0xD000, C.RESP_SLVERR)
        await self.send([E.setvl(n, 16, 1), E.fence()])
        await self.drain()
        passcnt = await self.reg_read(C.REG_LC_PASSCNT)
        self.reset_marks()
        await self.lc_arm(label)
        await self.send([E.load(20, 0xD000, sew=16, htag=0x7F8),  # TRAP LOAD_SLVERR
                         E.fma(C.MACC, 21, 20, 20, fmt=C.FP16, htag=0x7F9),  # FLUSHED
                         E.clrtrap(), E.fence()])
        await self.drain()
        await self.check_regs(label, 0, passcnt, 0)
        await self.check_quiet(label)

    async def fp64_one_lane(self, rng):
        label = "FP64 with one lane"
        n = self.g.vlen // 64
        for k in range(3):
            self.set_memory(0xC000 + 0x100 * k, pack(
                [0x3FF0000000000000 | rng.getrandbits(52) for _ in range(n)], 64))
        await self.send([E.setvl(n, 64, 1), E.load(10, 0xC000, sew=64),
                         E.load(11, 0xC100, sew=64), E.load(12, 0xC200, sew=64), E.fence()])
        await self.drain()
        passcnt = await self.reg_read(C.REG_LC_PASSCNT)
        self.reset_marks()
        await self.lc_arm(label)
        await self.send([E.fma(C.MACC, 12, 10, 11, fmt=C.FP64, htag=0x7F0), E.fence()])
        await self.drain()
        await self.check_regs(label, C.LC_DONE | C.LC_NOT_DIAG, passcnt, 0)
        await self.check_quiet(label)

    async def body(self):
        rng = self.cfg.rng("lane_compare_16")
        if not self.start_monitor():
            return
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        n = await self.reg_read(C.REG_LC_PASSCNT)
        res = await self.reg_read(C.REG_LC_RESULT)
        self.check(n == 0 and res == 0, f"after reset: LC_PASSCNT {n}, LC_RESULT 0x{res:x}")
        await self.armed_clean(rng)
        await self.reg_write(C.REG_LC_PASSCNT, 0)
        n = await self.reg_read(C.REG_LC_PASSCNT)
        self.check(n == 0, f"LC_PASSCNT {n} after a write, expected 0")
        await self.injected(rng)
        if self.g.nlanes == 1:
            await self.fp64_one_lane(rng)
        await self.flushed(rng)
        self.logger.info(f"diagnosed completions {self.ends}")
