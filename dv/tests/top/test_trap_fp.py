"""Precise FP traps: an enabled flag on one element traps the instruction with
cause FP, the lowest trapping element and the instruction's flags; younger
commands (FMAs, loads, a chained store of the trapping destination,
configuration commands) complete FLUSHED until CLRTRAP; the trapping
instruction's flags are not accrued; the destination keeps its old value."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

ONE32, BIG32, INF32, ZERO32, THIRD32 = 0x3F800000, 0x7F7FFFFF, 0x7F800000, 0, 0x3EAAAAAB
ONE64, BIG64 = 0x3FF0000000000000, 0x7FEFFFFFFFFFFFFF


@pyuvm.test()
class TestTrapFp(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("trap")
        g = self.g
        frames = []
        vlmax32 = g.vlen // 32
        cases = [  # (trap enables, a element, b element, function, cause flag)
            (C.OF, BIG32, BIG32, C.MUL),
            (C.NV, INF32, ZERO32, C.MUL),
            (C.NX, THIRD32, THIRD32, C.MUL),
            (C.NV | C.OF, INF32, ZERO32, C.MACC),
            (C.UF, 0x00800001, 0x3F000000, C.MUL),
        ]
        addr = 0x6000
        for n, (en, ea, eb, funct) in enumerate(cases):
            k = rng.randrange(vlmax32) if n else vlmax32 - 1  # trapping element
            a = [ONE32] * vlmax32
            b = [ONE32] * vlmax32
            a[k], b[k] = ea, eb
            if n % 2 and k + 2 < vlmax32:  # a second trapping element above k
                a[k + 2], b[k + 2] = ea, eb
            self.set_memory(addr, pack(a, 32))
            self.set_memory(addr + 0x100, pack(b, 32))
            frames += [E.setvl(vlmax32, 32, 1), E.load(8, addr), E.load(9, addr + 0x100),
                       E.clrflags(), E.settrap(0),
                       E.fma(funct, 11, 8, 9),                 # same flags, trap disabled
                       E.settrap(en),
                       E.fma(C.MUL, 10, 13, 13),               # v13 is zero: exact
                       E.fma(funct, 10, 8, 9, htag=0x100 + n),  # traps at element k
                       E.store(10, addr + 0x200),             # chained store: FLUSHED
                       E.fma(C.ADD, 11, 8, 8),
                       E.load(12, addr),
                       E.setvl(3, 64, 1),
                       E.getflags(),
                       E.clrtrap(htag=0x200 + n),
                       E.getflags(htag=0x300 + n),             # flags of committed work only
                       E.settrap(0),
                       E.setvl(vlmax32, 32, 1),
                       E.store(10, addr + 0x300)]              # destination unchanged
            addr += 0x400
        # FP64 trap in a two-beat register, highest element
        vlmax64 = g.vlen // 64
        a = [ONE64] * vlmax64
        a[-1] = BIG64
        self.set_memory(addr, pack(a, 64))
        frames += [E.setvl(vlmax64, 64, 1), E.load(14, addr, sew=64), E.settrap(C.OF),
                   E.fma(C.MUL, 15, 14, 14, fmt=C.FP64), E.fma(C.ADD, 16, 14, 14, fmt=C.FP64),
                   E.clrtrap(), E.settrap(0), E.store(15, addr + 0x100, sew=64)]
        await self.send(frames)
