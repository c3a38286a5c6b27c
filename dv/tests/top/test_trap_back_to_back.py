"""Back-to-back traps separated only by CLRTRAP (the programming model's trap
rules: a CLRTRAP sent behind a trapping command completes OK and the
commands behind it execute normally). One stream, sent without waiting:
trapping command, CLRTRAP, trapping command, CLRTRAP, ..., each trap an FMA
with OF enabled (the square of a group holding one FP32 maximum: overflow
on that element), a load that answers SLVERR
on one beat, or an illegal command; the trapping FMAs and loads write
groups that the next trapping command reads, and an independent writer sits
between some of them and their CLRTRAP (FLUSHED). Expected: every response
from the model (TRAP, cause, lowest element, flags, FLUSHED, OK), and the
register file equal to the model's after the stream and at the end."""

import pyuvm

from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapBackToBack(OgvTrapBase):
    async def body(self):
        rng = self.cfg.rng("b2b")
        g = self.g
        bb = g.beat_bytes
        for rnd in range(3):
            lmul = (8, 4, 2)[rnd]
            vlmax = lmul * g.vlen // 32
            regs = list(range(0, 32, lmul))
            srcs = []
            for s in range(4):
                a = [ONE32] * vlmax
                a[rng.randrange(vlmax)] = BIG32
                srcs.append(0x4000 + s * 0x800)
                self.set_memory(srcs[-1], pack(a, 32))
            frames = [E.setvl(vlmax, 32, lmul)]
            frames += [E.load(r, srcs[i % 4]) for i, r in enumerate(regs)]
            frames += [E.settrap(C.OF), E.fence()]
            for t in range(12):
                kind = rng.choice(("fma", "fma", "load", "illegal"))
                vd, v1 = rng.choice(regs), rng.choice(regs)
                htag = 0x1000 * (rnd + 1) + t
                if kind == "fma":
                    frames.append(E.fma(C.MUL, vd, v1, v1, htag=htag))  # BIG x BIG
                elif kind == "load":
                    ea = 0xC000 + t * 0x400 + rng.randrange(lmul * g.vreg_bytes)
                    self.set_read_error(ea - ea % bb, C.RESP_SLVERR)
                    frames.append(E.load(vd, 0xC000 + t * 0x400, htag=htag))
                else:
                    frames.append(E.setrm(5, htag=htag))  # SETRM above 4: illegal
                if rng.random() < 0.5:
                    frames.append(E.fma(C.ADD, rng.choice(regs), v1, v1, htag=htag + 0x100))
                frames.append(E.clrtrap(htag=htag + 0x200))
            frames += [E.settrap(0)]
            await self.send(frames)
            await self.drain()
            await self.check_vrf_now(f"round {rnd} (LMUL {lmul}): after 12 traps")
