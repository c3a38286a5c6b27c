"""MISC-class traps: an enabled flag on one element traps the instruction with
cause FP, the lowest trapping element and the instruction's flags: FLT and
FLE on a quiet NaN (NV, signaling compares), FEQ and MIN on a signaling NaN
(NV), a narrowing convert FP64 to FP16 at overflow (OF), FP32 to FP16 in the
subnormal range (UF), FP32 to int32 inexact (NX) and out of range (NV),
int64 to FP16 beyond its range (OF), uint64 to FP32 inexact (NX). FEQ on a
quiet NaN and CLASS, sign injection and moves of NaNs raise nothing and do
not trap with every trap enabled. Younger commands complete FLUSHED until
CLRTRAP, and the trapping instruction's flags are not accrued. The trapping
instruction rewrites the values its destination already holds (the same
operation run first with the trap disabled), so this test does not depend
on the history-buffer restore (test_misc_rollback checks that)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_trap_case import place_operands, trap_frames
from model import consts as C
from model import encode as E

ALL = C.NV | C.DZ | C.OF | C.UF | C.NX
ONE32, QNAN32, SNAN32 = 0x3F800000, 0x7FC00000, 0x7F800001
ONE64 = 0x3FF0000000000000
ONE_OF = {C.T_FP64: ONE64, C.T_FP32: ONE32, C.T_FP16: 0x3C00, C.T_BF16: 0x3F80,
          C.T_I32: 1, C.T_U32: 1, C.T_I64: 1, C.T_U64: 1}
# (trap enables, function, (stype, dtype) for CVT else None, element of a,
#  element of b, position)
CASES = [
    (C.NV, C.FLT, None, ONE32, QNAN32, "random"),
    (C.NV, C.FLE, None, QNAN32, ONE32, "last"),
    (C.NV, C.FEQ, None, ONE32, SNAN32, "random"),
    (C.NV, C.MIN, None, SNAN32, ONE32, "first"),
    (ALL, C.FEQ, None, QNAN32, QNAN32, "none"),
    (ALL, C.CLASS, None, ONE32, SNAN32, "none"),
    (ALL, C.SGNJN, None, SNAN32, SNAN32 | 0x80000000, "none"),
    (ALL, C.MVVV, None, ONE32, SNAN32, "none"),
    (C.OF, C.CVT, (C.T_FP64, C.T_FP16), 0, 0x40F0000000000000, "random"),  # 65536
    (C.UF, C.CVT, (C.T_FP32, C.T_FP16), 0, 0x33C00001, "random"),  # inexact, tiny
    (C.NX, C.CVT, (C.T_FP32, C.T_I32), 0, 0x3FC00000, "random"),   # 1.5
    (C.NV, C.CVT, (C.T_FP32, C.T_I32), 0, 0x4F000000, "last"),     # 2^31
    (C.OF, C.CVT, (C.T_I64, C.T_FP16), 0, 1 << 20, "random"),
    (C.NX, C.CVT, (C.T_U64, C.T_FP32), 0, (1 << 63) + 1, "first"),
]


@pyuvm.test()
class TestMiscTrap(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        rng = self.cfg.rng("misc_trap")
        g = self.g
        frames = []
        addr = 0x6000
        for n, (en, funct, types, ea, eb, pos) in enumerate(CASES):
            stype, dtype = types or (C.T_FP32, C.T_FP32)
            sw = C.TYPE_WIDTH[stype]
            dw = C.TYPE_WIDTH[dtype]
            vlmax = g.vlen // sw
            place_operands(self, rng, n, addr, vlmax, sw, ONE_OF[stype], ea, eb, pos)
            rm = rng.randrange(5)
            fields = (stype, dtype) if types else (0, 0)  # STYPE, DTYPE: CVT only

            def op(htag=0, funct=funct, fields=fields, rm=rm):
                return E.misc(funct, 12, 8, 9, fmt=C.FP32, rm=rm, stype=fields[0],
                              dtype=fields[1], htag=htag)
            frames += [E.setvl(vlmax, sw, 1), E.load(8, addr, sew=sw),
                       E.load(9, addr + 0x100, sew=sw)]
            frames += trap_frames(
                op, en, n,
                younger=[E.store(12, addr + 0x200, sew=sw),    # chained store: FLUSHED
                         E.load(13, addr, sew=sw)],
                tail=[E.setvl(max(1, dw // sw) * g.vlen // dw, dw, max(1, dw // sw)),
                      E.store(12, addr + 0x300, sew=dw)])      # first run's results
            addr += 0x400
        await self.send(frames)
