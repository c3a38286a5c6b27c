"""Precise FP traps of FDOT4: an enabled flag (NV from inf x 0, from an E5M2
signalling NaN or a signalling NaN accumulator, and from inf - inf; OF
from a sum past the largest finite FP32 value in RUP and RDN; NX) on one
element traps the instruction with cause FP, the lowest trapping element
(a second trapping element above it in half the cases) and the
instruction's flags; the destination keeps its old value (history-buffer
rollback: the accumulator group is stored after CLRTRAP); younger commands
(a chained store of the destination, an FMA, a load, SETVL, GETFLAGS)
complete FLUSHED until CLRTRAP; the trapping instruction's flags are not
accrued, the flags of the same FDOT4 with the trap disabled are. Enabled
UF and DZ traps, which FDOT4 never raises, let it complete OK. Every
response and the stored groups against the reference model, and the whole
register file after each case."""

import pyuvm

from env.ogv_fp8_stim import E4M3, E5M2, FLT_MAX, INF8, MAXFIN8, ONE8, SNAN32, word8
from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32 = 0x3F800000
THIRD32 = 0x3EAAAAAB


@pyuvm.test()
class TestFdot4Trap(OgvTrapBase):
    def cases(self):
        """(enables, fa, fb, rm, a word, b word, accumulator, scalar form) of
        the trapping element; the other elements are exact."""
        big = (word8([MAXFIN8[E4M3]] * 4), word8([MAXFIN8[E4M3]] * 4))
        return [
            (C.NV, E5M2, E4M3, C.RNE, word8([INF8, 0x3C, 0, 0]), word8([0, 0x38, 0, 0]),
             ONE32, False),                                       # inf x 0
            (C.NV, E4M3, E5M2, C.RTZ, word8([0x38] * 4), word8([0x3C, 0x7D, 0x3C, 0x3C]),
             ONE32, False),                                       # E5M2 signalling NaN
            (C.NV, E4M3, E4M3, C.RDN, word8([0x38] * 4), word8([0x38] * 4), SNAN32,
             False),                                              # signalling accumulator
            (C.NV | C.OF, E5M2, E5M2, C.RUP, word8([INF8, 0, 0, 0]),
             word8([0xBC, 0, 0, 0]), 0x7F800000, False),          # -inf + inf
            (C.OF, E4M3, E4M3, C.RUP, big[0], big[1], FLT_MAX, False),
            (C.OF, E4M3, E4M3, C.RDN, big[0] | 0x80808080, big[1], FLT_MAX | 1 << 31,
             False),
            (C.NX, E4M3, E5M2, C.RNE, word8([0x38] * 4), word8([0x3C] * 4), THIRD32,
             False),
            (C.NV, E5M2, E4M3, C.RMM, word8([INF8, 0, 0, 0]), word8([0, 0, 0, 0]), ONE32,
             True),                                               # scalar: inf x 0
            (C.UF | C.DZ, E4M3, E4M3, C.RNE, word8([0x01] * 4), word8([0x01] * 4), 1,
             False),                                              # never raised: OK
        ]

    async def body(self):
        rng = self.cfg.rng("fdot4_trap")
        g = self.g
        n = g.vlen // 32
        addr = 0x6000
        for m, (en, fa, fb, rm, ea, eb, ec, vs) in enumerate(self.cases()):
            k = rng.randrange(n) if m else n - 1  # trapping element
            a = [word8([ONE8[fa]] * 4)] * n
            b = [word8([ONE8[fb]] * 4)] * n
            c = [ONE32] * n
            if vs:  # the scalar's infinity meets the zero in byte 0 of element k only
                b[k] = word8([0] + [ONE8[fb]] * 3)
                scalar = ea
            else:
                a[k], scalar = ea, None
                b[k] = eb
            c[k] = ec
            if m % 2 and k + 2 < n and not vs:  # a second trapping element above k
                a[k + 2], b[k + 2], c[k + 2] = ea, eb, ec
            self.set_memory(addr, pack(a, 32))
            self.set_memory(addr + 0x100, pack(b, 32))
            self.set_memory(addr + 0x200, pack(c, 32))
            htag = 0x100 + m
            self.logger.info(f"case {m}: enables 0x{en:02x} element {k}")
            await self.send([
                E.setvl_any(4 * n, 8, 1), E.seg_load(8, addr, sew=8),
                E.seg_load(9, addr + 0x100, sew=8),
                E.setvl(n, 32, 1), E.load(10, addr + 0x200), E.load(11, addr + 0x200),
                E.clrflags(), E.settrap(0),
                E.fdot4(11, 8, 9, fa, fb, rm=rm, scalar=scalar),        # flags, no trap
                E.settrap(en),
                E.fdot4(12, 13, 13, E4M3, E4M3),                        # zero sources: exact
                E.fdot4(10, 8, 9, fa, fb, rm=rm, scalar=scalar, htag=htag),  # traps at k
                E.store(10, addr + 0x300),                              # chained: FLUSHED
                E.fma(C.ADD, 14, 11, 11),
                E.load(15, addr),
                E.setvl(3, 64, 1),
                E.getflags(),
                E.clrtrap(htag=0x200 + m),
                E.getflags(htag=0x300 + m),                             # committed work only
                E.settrap(0),
                E.setvl(n, 32, 1),
                E.store(10, addr + 0x380),                              # destination unchanged
                E.store(11, addr + 0x400)])
            await self.drain()
            await self.check_vrf_now(f"after FDOT4 trap case {m}")
            if en & (C.NV | C.OF | C.NX):
                self.check_not_written(addr + 0x300, 4 * n,
                                       f"case {m}: FLUSHED chained store")
            addr += 0x800
