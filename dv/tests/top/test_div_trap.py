"""DIV-class traps: an enabled DZ or NV flag on one element (x / 0, 0 / 0, the
square root of a negative number, a signaling NaN, RDIV by zero, a
vector-scalar division by a zero scalar, FP64 in the last element of a
two-beat register, FP16 inside a lane word) traps the instruction with cause
FP, the lowest trapping element and the instruction's flags; a second
trapping element above it does not change the index; younger commands (a
chained store of the trapping destination, an FMA, a load, GETFLAGS)
complete FLUSHED until CLRTRAP; the trapping instruction's flags are not
accrued. An enabled flag that no element raises does not trap. The trapping
instruction rewrites the values its destination already holds (the same
division run first with the trap disabled), so this test does not depend on
the history-buffer restore (test_div_rollback checks that)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_trap_case import place_operands, trap_frames
from model import consts as C
from model import encode as E

ONE = {C.FP64: 0x3FF0000000000000, C.FP32: 0x3F800000, C.FP16: 0x3C00, C.BF16: 0x3F80}
NEG_ONE = {C.FP64: 0xBFF0000000000000, C.FP32: 0xBF800000, C.FP16: 0xBC00, C.BF16: 0xBF80}
SNAN = {C.FP64: 0x7FF0000000000001, C.FP32: 0x7F800001, C.FP16: 0x7C01, C.BF16: 0x7F81}


@pyuvm.test()
class TestDivTrap(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def body(self):
        rng = self.cfg.rng("div_trap")
        g = self.g
        # (trap enables, function, fmt, a element, b element, scalar form, position)
        cases = [
            (C.DZ, C.DIV, C.FP32, 0, ONE[C.FP32], False, "random"),
            (C.NV, C.DIV, C.FP32, 0, 0, False, "random"),
            (C.NV, C.SQRT, C.FP32, ONE[C.FP32], NEG_ONE[C.FP32], False, "random"),
            (C.DZ, C.RDIV, C.FP32, ONE[C.FP32], 0, False, "random"),
            (C.NV, C.DIV, C.FP32, ONE[C.FP32], SNAN[C.FP32], False, "first"),
            (C.DZ | C.NV, C.DIV, C.BF16, 0, ONE[C.BF16], False, "random"),
            (C.DZ, C.DIV, C.FP64, 0, ONE[C.FP64], False, "last"),
            (C.NV, C.SQRT, C.FP16, ONE[C.FP16], NEG_ONE[C.FP16], False, "random"),
            (C.DZ, C.DIV, C.FP16, 0, ONE[C.FP16], True, "first"),
            (C.OF, C.DIV, C.FP32, 0, ONE[C.FP32], False, "none"),  # DZ raised, OF enabled
        ]
        frames = []
        addr = 0x6000
        for n, (en, funct, fmt, ea, eb, vs, pos) in enumerate(cases):
            sew = C.FMT_WIDTH[fmt]
            vlmax = g.vlen // sew
            place_operands(self, rng, n, addr, vlmax, sew, ONE[fmt], ea, eb, pos)
            scalar = 0 if vs else None
            rm = rng.randrange(5)  # one mode for both runs: the same results

            def op(htag=0, funct=funct, fmt=fmt, scalar=scalar, rm=rm):
                return E.div(funct, 10, 8, 9, fmt=fmt, rm=rm, scalar=scalar, htag=htag)
            frames += [E.setvl(vlmax, sew, 1), E.load(8, addr, sew=sew),
                       E.load(9, addr + 0x100, sew=sew)]
            frames += trap_frames(
                op, en, n,
                younger=[E.store(10, addr + 0x200, sew=sew),   # chained store: FLUSHED
                         E.fma(C.ADD, 11, 8, 8, fmt=fmt),
                         E.load(12, addr, sew=sew)],
                tail=[E.store(10, addr + 0x300, sew=sew)])     # first run's results
            addr += 0x400
        await self.send(frames)
