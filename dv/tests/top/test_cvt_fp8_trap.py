"""FP8 conversion traps: an enabled flag on one element traps the
instruction with cause FP, the lowest trapping element and the
instruction's flags (programming model, traps; misc and convert pipe
chapter, Element index and flags), for every flag an FP8 conversion
raises: narrowing overflow (OF: E4M3 to its NaN with SAT 0, to 448 with
SAT 1, E5M2 to infinity and, toward zero, to 57,344), an infinity to E4M3
with SAT 0 (NV), a signaling NaN source (NV), the subnormal range (UF),
inexact (NX), and widening an E5M2 signaling NaN (NV); with the trapping
element first, last or at random (a second one above it in odd cases), in
both FP8 formats and from FP32, FP16 and BF16. The same conversion of
values that raise no enabled flag (an E4M3 code that is an E5M2 signaling
NaN, an infinity with SAT 1, an overflow with only other flags enabled)
does not trap. Younger commands (a chained SEW-8 store of the
destination, a load) complete FLUSHED until CLRTRAP, and the trapping
instruction's flags are not accrued. The trapping instruction rewrites the
values its destination already holds (the same conversion run first with
the trap disabled), so this test does not depend on the history-buffer
restore (test_cvt_fp8_rollback checks that)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import cvt8_frame
from env.ogv_trap_case import place_operands, trap_frames
from model import consts as C
from model import encode as E

ALL = C.NV | C.DZ | C.OF | C.UF | C.NX
E4M3, E5M2 = 0, 1
FP32, FP16, BF16 = C.T_FP32, C.T_FP16, C.T_BF16
ONE = {FP32: 0x3F800000, FP16: 0x3C00, BF16: 0x3F80, 0: 0x38}
WIDTH = {FP32: 32, FP16: 16, BF16: 16, 0: 8}
# (enables, stype, dtype, F8A, SAT, rm or None (random), element, position)
CASES = [
    (C.OF, FP32, 0, E4M3, 0, C.RNE, 0x43F00000, "random"),     # 480 -> NaN
    (C.OF, FP32, 0, E4M3, 1, None, 0x47000000, "last"),       # 32768 -> 448
    (C.OF, FP16, 0, E5M2, 0, C.RNE, 0x7BFF, "first"),          # 65504 -> inf
    (C.OF, BF16, 0, E5M2, 0, C.RTZ, 0x4780, "random"),         # 65536 -> 57,344
    (C.NV, FP32, 0, E4M3, 0, None, 0xFF800000, "random"),     # -inf -> NaN, NV
    (C.NV, FP16, 0, E5M2, 1, None, 0x7C01, "random"),         # signaling NaN
    (C.NV, BF16, 0, E4M3, 1, None, 0xFF81, "first"),
    (C.UF, FP32, 0, E4M3, 0, C.RNE, 0x3A800000, "random"),     # 2^-10: tiny, inexact
    (C.UF, FP16, 0, E5M2, 1, C.RUP, 0x0001, "last"),           # 2^-24 -> 2^-16
    (C.NX, BF16, 0, E4M3, 0, C.RDN, 0x3F81, "random"),         # 1 + 2^-7
    (C.NX, FP32, 0, E5M2, 1, C.RMM, 0x3FA00000, "random"),     # 1.25 (tie) -> 1.5
    (C.NV, 0, FP32, E5M2, 0, None, 0x7D, "random"),           # widening signaling NaN
    (C.NV, 0, BF16, E5M2, 0, None, 0xFD, "last"),
    (C.NV, 0, FP16, E5M2, 0, None, 0x7F, "none"),             # quiet NaN: no NV
    (ALL, 0, FP32, E4M3, 0, None, 0x7D, "none"),              # finite in E4M3: no flag
    (ALL, 0, FP16, E4M3, 0, None, 0xFF, "none"),              # the E4M3 NaN is quiet
    (C.NV, FP32, 0, E4M3, 1, None, 0x7F800000, "none"),       # inf, SAT 1: no flag
    (C.NV | C.UF, FP32, 0, E5M2, 0, C.RNE, 0x47800000, "none"),  # OF, NX not enabled
]


@pyuvm.test()
class TestCvtFp8Trap(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    async def body(self):
        rng = self.cfg.rng("cvt_fp8_trap")
        g = self.g
        frames = []
        addr = 0x8000
        for n, (en, st, dt, f8a, sat, rm, elem, pos) in enumerate(CASES):
            sw, dw = WIDTH[st], WIDTH[dt]
            vlmax = g.vlen // sw
            pos = "random" if pos == "none" else pos
            place_operands(self, rng, n, addr, vlmax, sw, ONE[st], 0, elem, pos)
            rmv = rng.randrange(5) if rm is None else rm
            dregs = max(1, dw // sw)

            def op(htag=0, st=st, dt=dt, f8a=f8a, sat=sat, rmv=rmv):
                return cvt8_frame(12, 9, st, dt, f8a, sat, rmv, htag=htag)
            # VS2 = v9 (b); the destination group at v12 (up to 4 registers)
            frames += [E.setvl_any(vlmax, sw, 1), E.seg_load(9, addr + 0x100, sew=sw)]
            frames += trap_frames(
                op, en, n,
                younger=[E.setvl_any(dregs * g.vlen // dw, dw, dregs),
                         E.seg_store(12, addr + 0x200, sew=dw),   # chained store: FLUSHED
                         E.seg_load(13 if dregs == 1 else 16, addr, sew=dw)],
                tail=[E.setvl_any(dregs * g.vlen // dw, dw, dregs),
                      E.seg_store(12, addr + 0x300, sew=dw)])     # first run's results
            addr += 0x400
        await self.send(frames)
