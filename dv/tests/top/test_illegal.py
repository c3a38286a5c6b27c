"""Illegal commands of every kind complete as TRAP with cause ILLEGAL (host tag
and sequence number echoed), put the unit in the trapped state (the next
command completes FLUSHED) and are left with CLRTRAP: unknown class and
function, reserved bits, an FMA at SEW 8, SETRM above 4, RM 5 and 6, FMT not
matching SEW, misaligned register groups, VSCALAR and WIDEN where not allowed,
widening overlap, base address above 32 bits, malformed frames (early and late
TLAST), loads and stores whose FMT does not match SEW, and commands of units
this build does not contain."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E


def _cmd(cls, funct, fmt=C.FP32, **kw):
    """A vector-class command word; FMT matches the SEW 32 the cases run at, so
    that each case breaks one rule only."""
    return E.vector_word(cls, funct, fmt=fmt, **kw)


@pyuvm.test()
class TestIllegal(OgvBaseTest):
    async def body(self):
        illegal = [
            [E.common_word(6, 0)], [E.common_word(15, 3)],              # class
            [E.common_word(C.CLS_CFG, 7)], [E.common_word(C.CLS_CFG, 63)],
            [_cmd(C.CLS_FMA, 17)], [_cmd(C.CLS_FMA, 40)],
            [_cmd(C.CLS_LOAD, 3), 0x100], [_cmd(C.CLS_STORE, 9), 0x100],
            [E.setvl(4, 32, 1)[0] | (1 << 40)],                          # reserved 47:40
            [_cmd(C.CLS_FMA, C.ADD, fmt=C.FP32) | (1 << 47)],
            [E.setvl(4, 32, 1)[0] | (1 << 14)],                          # cfg reserved
            [E.setvl(4, 32, 1)[0] | (1 << 36)],
            [E.setrm(1)[0] | (1 << 13)], [E.settrap(1)[0] | (1 << 20)],
            [E.fence()[0] | (1 << 10)], [E.clrflags()[0] | (1 << 31)],
            E.setrm(5), E.setrm(6), E.setrm(7),                          # SETRM > 4
            E.fma(C.ADD, 1, 2, 3, rm=5), E.fma(C.MUL, 1, 2, 3, rm=6),    # RM 5, 6
            E.fma(C.ADD, 1, 2, 3, fmt=C.FP64),                           # FMT vs SEW 32
            E.fma(C.ADD, 1, 2, 3, fmt=C.FP16), E.fma(C.ADD, 1, 2, 3, fmt=C.BF16),
            E.fma(C.ADD, 1, 2, 3, fmt=C.FP32, widen=1),                  # WIDEN at SEW 32
            E.load(0, 1 << 32), E.store(0, 0xFFFF_0000_0000_1000),       # base > 32 bits
            E.load(0, 0x100, sew=64), E.store(0, 0x100, sew=16),         # FMT vs SEW 32
            [_cmd(C.CLS_LOAD, C.LS_UNIT, vscal=1), 0x100],               # VSCALAR on a load
            [_cmd(C.CLS_STORE, C.LS_UNIT, widen=1), 0x100],              # WIDEN on a store
            [_cmd(C.CLS_LOAD, C.LS_UNIT)],                               # early TLAST
            [_cmd(C.CLS_FMA, C.ADD, fmt=C.FP32, vscal=1)],
            [_cmd(C.CLS_FMA, C.ADD, fmt=C.FP32), 0x3F800000],            # late TLAST
            [E.fence()[0], 0],
            [_cmd(C.CLS_STORE, C.LS_UNIT), 0x100, 0x200],
            E.div(C.DIV, 1, 2, 3, fmt=C.FP64),                           # FMT vs SEW 32
            [_cmd(C.CLS_DIV, C.DIV, fmt=C.FP32, widen=1)],               # WIDEN on DIV
            [_cmd(C.CLS_DIV, 3, fmt=C.FP32)],                            # DIV function 3
            [_cmd(C.CLS_DIV, C.SQRT, vs2=3, fmt=C.FP32, vscal=1), 0],
            E.misc(C.MIN, 1, 2, 3), E.misc(C.CVT, 1, 0, 2, dtype=C.T_I32, stype=C.T_FP32),
            E.misc(C.MVVF, 1, 0, 0, scalar=0x3F800000),
        ]
        # register groups not aligned (LMUL 2, 4 and 8)
        grp = []
        for lmul in (2, 4, 8):
            grp += [E.fma(C.ADD, 1, 0, 0), E.fma(C.ADD, 0, lmul + 1, 0),
                    E.fma(C.MACC, 0, 0, lmul - 1), E.load(lmul - 1, 0x100),
                    E.store(1, 0x100)]
        # widening: FP32 destination group overlapping a source, MADD forms,
        # LMUL 8, VD not aligned to 2 x LMUL
        wide = [E.fma(C.ADD, 0, 0, 2, fmt=C.FP16, widen=1),
                E.fma(C.MUL, 2, 4, 3, fmt=C.FP16, widen=1),
                E.fma(C.MADD, 0, 4, 6, fmt=C.FP16, widen=1),
                E.fma(C.NMSUB, 0, 4, 6, fmt=C.BF16, widen=1),
                E.fma(C.ADD, 1, 4, 6, fmt=C.FP16, widen=1)]
        frames = []
        for n, f in enumerate(illegal):
            f = list(f)
            f[0] = (f[0] & ~(0xFFFF << 48)) | ((0x1000 + n) << 48)
            frames += [E.setvl(8, 32, 1), f, E.setvl(4, 32, 1), E.clrtrap()]
        for n, f in enumerate(grp):
            lmul = (2, 4, 8)[n // 5]
            frames += [E.setvl(8, 32, lmul), f, E.fma(C.ADD, 0, 0, 0), E.clrtrap()]
        for f in wide[:4]:
            frames += [E.setvl(8, 16, 2), f, E.clrtrap()]
        frames += [E.setvl(8, 16, 8), E.fma(C.ADD, 0, 8, 16, fmt=C.FP16, widen=1),
                   E.clrtrap()]
        frames += [E.setvl(8, 16, 1), wide[4], E.clrtrap()]
        # SEW 8 is legal in SETVL, for loads, stores and FP8 only: an FMA there is not
        frames += [E.setvl_raw(0, 0, 8), E.fma(C.ADD, 1, 2, 3), E.clrtrap()]
        # an illegal CLRTRAP-looking command while trapped is FLUSHED, a legal one clears
        frames += [E.setrm(5), [E.clrtrap()[0] | (1 << 40)], E.getflags(), E.clrtrap(),
                   E.getflags()]
        await self.send(frames)
