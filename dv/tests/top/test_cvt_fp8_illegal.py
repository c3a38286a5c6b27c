"""Illegal FP8 conversion encodings (programming model, FP8 conversions and
Legality; misc and convert pipe chapter, FP8 conversions) complete as TRAP
with cause ILLEGAL (host tag echoed), trap the unit (the next command is
FLUSHED) and are left with CLRTRAP: F8CVT with both type fields non-zero,
with FP64 or an integer type on the other side (both fields zero
included), SAT on a widening conversion, a SEW that does not match the
source (an FP8 source at SEW 16 or 32, an FP32 or FP16 source at SEW 8, a
narrowing at another source width), F8B on a MISC command, F8A, SAT or
F8CVT on MISC functions other than CVT, F8A or SAT without F8CVT, VSCALAR
on a CVT with F8CVT, reserved bits 43:40 beside F8CVT, FP8 bits on the DIV
class, a destination group of more than 8 registers (widening LMUL 4 to
FP32, LMUL 8 to FP16 and BF16), a destination group not aligned to its
size, a source group not aligned to LMUL, and destination groups that
overlap the source group. The legal neighbours of these cases (the largest
legal groups, aligned non-overlapping groups, FMT not checked) complete OK
with their results checked against the reference model, so that the
legality rules are not wider than the specification's."""

import copy

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_cvt8_sweep import cvt8_frame
from model import consts as C
from model import encode as E
from model.misc_class import f8_bits

FP32, FP16, BF16 = C.T_FP32, C.T_FP16, C.T_BF16


def _with(frame, **bits):
    f = list(frame)
    f[0] |= f8_bits(**bits)
    return f


@pyuvm.test()
class TestCvtFp8Illegal(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC", "DIV"}

    async def body(self):
        sv = E.setvl_any
        w8 = cvt8_frame
        # (SETVL (sew, lmul), command, legal)
        cases = [
            ((8, 1), w8(8, 2, FP16, FP32, 0), False),           # both types non-zero
            ((8, 1), w8(8, 2, 0, 0, 1), False),                 # FP64 on the other side
            ((8, 1), w8(8, 2, 0, C.T_I32, 0), False),
            ((8, 1), w8(8, 2, 0, C.T_U64, 1), False),
            ((8, 1), w8(8, 2, 0, FP32, 0, sat=1), False),        # SAT on widening
            ((16, 1), w8(8, 2, 0, FP32, 0), False),              # FP8 source at SEW 16
            ((32, 1), w8(8, 2, 0, FP16, 1), False),
            ((8, 1), w8(8, 2, FP32, 0, 0), False),               # FP32 source at SEW 8
            ((8, 1), w8(8, 2, FP16, 0, 1, sat=1), False),
            ((16, 1), w8(8, 2, FP32, 0, 0), False),              # source width != SEW
            ((32, 1), w8(8, 2, BF16, 0, 0), False),
            ((64, 1), w8(8, 2, C.T_FP64, 0, 0), False),          # FP64 source
            ((32, 1), w8(8, 2, C.T_I32, 0, 1), False),           # integer source
            ((64, 1), w8(8, 2, C.T_U64, 0, 1), False),
            ((8, 1), _with(w8(8, 2, 0, FP32, 0), f8a=0, f8cvt=0, f8b=1), False),  # F8B
            ((32, 1), _with(E.misc(C.MIN, 8, 4, 2, fmt=C.FP32), f8a=1, f8cvt=0), False),
            ((32, 1), _with(E.misc(C.MVVV, 8, 0, 2, fmt=C.FP32), f8cvt=1), False),
            ((32, 1), _with(E.misc(C.CLASS, 8, 0, 2, fmt=C.FP32), f8cvt=0, sat=1), False),
            ((32, 1), _with(E.misc(C.FEQ, 8, 4, 2, fmt=C.FP32, scalar=0), f8a=1, f8cvt=1),
             False),
            ((32, 1), _with(E.misc(C.CVT, 8, 0, 2, stype=FP32, dtype=FP16), f8a=1, f8cvt=0),
             False),                                             # F8A without F8CVT
            ((32, 1), _with(E.misc(C.CVT, 8, 0, 2, stype=FP32, dtype=FP16), f8cvt=0, sat=1),
             False),                                             # SAT without F8CVT
            ((8, 1), E.misc(C.CVT, 8, 0, 2, stype=0, dtype=FP32), False),  # SEW 8, no F8CVT
            ((32, 1), _with(E.misc(C.CVT, 8, 0, 2, stype=FP32, dtype=0, scalar=0), f8a=0),
             False),                                             # VSCALAR
            ((32, 1), [w8(8, 2, FP32, 0, 0)[0] | (1 << 40)], False),  # reserved 43:40
            ((32, 1), [w8(8, 2, FP32, 0, 0)[0] | (1 << 43)], False),
            ((32, 1), _with(E.div(C.DIV, 8, 4, 2), f8a=1, f8cvt=1), False),  # FP8 bits on DIV
            ((32, 1), _with(E.div(C.SQRT, 8, 0, 2), f8cvt=0, sat=1), False),
            ((8, 4), w8(0, 16, 0, FP32, 0), False),              # 16 destination registers
            ((8, 8), w8(0, 8, 0, FP16, 1), False),
            ((8, 8), w8(16, 0, 0, BF16, 0), False),
            ((8, 2), w8(12, 2, 0, FP32, 0), False),              # VD not aligned to 8
            ((8, 1), w8(10, 2, 0, FP32, 1), False),              # VD not aligned to 4
            ((8, 2), w8(8, 3, 0, FP16, 0), False),               # VS2 not aligned to LMUL
            ((32, 8), w8(1, 8, FP32, 0, 0), False),              # VD not aligned to 2
            ((32, 4), w8(0, 6, FP32, 0, 1), False),              # VS2 not aligned to 4
            ((8, 2), w8(16, 18, 0, FP32, 0), False),             # overlap, widening
            ((8, 2), w8(16, 18, 0, FP16, 1), False),
            ((8, 1), w8(4, 6, 0, FP32, 0), False),
            ((32, 1), w8(4, 4, FP32, 0, 0), False),              # overlap, narrowing
            ((32, 8), w8(10, 8, FP32, 0, 1, sat=1), False),
            ((16, 8), w8(4, 0, FP16, 0, 0), False),
            ((16, 2), w8(3, 2, BF16, 0, 1), False),
        ]
        legal = [
            ((8, 2), w8(8, 16, 0, FP32, 0), True),               # 8 destination registers
            ((8, 4), w8(8, 16, 0, FP16, 1), True),
            ((8, 4), w8(24, 0, 0, BF16, 0), True),
            ((8, 1), w8(4, 6, 0, FP16, 1), True),                # VD 4-5, VS2 6: no overlap
            ((32, 8), w8(2, 8, FP32, 0, 0, sat=1), True),
            ((16, 8), w8(4, 8, FP16, 0, 1), True),
            ((16, 2), w8(3, 4, BF16, 0, 0), True),               # one register, any VD
            ((32, 1), w8(5, 4, FP32, 0, 1, fmt=C.FP64), True),   # FMT not checked
            ((8, 1), w8(4, 1, 0, FP32, 0, fmt=C.BF16), True),
        ]
        # every register from the randomly filled memory, so that the legal
        # conversions convert random elements
        n64 = 8 * self.g.vlen // 64
        frames = [E.setvl(n64, 64, 8)] + [E.load(r, 0x1000 + 0x800 * k, sew=64)
                                           for k, r in enumerate((0, 8, 16, 24))]
        await self.send(frames)
        frames = []
        shadow = copy.deepcopy(self.sb.model)
        for n, ((sew, lmul), cmd, ok) in enumerate(cases + legal):
            cmd = list(cmd)
            cmd[0] = (cmd[0] & ~(0xFFFF << 48)) | ((0x1000 + n) << 48)
            vlmax = lmul * self.g.vlen // sew
            group = [sv(vlmax, sew, lmul), cmd, E.setvl(4, 32, 1), E.clrtrap()]
            # the table is the specification's; the model must agree with it
            rsp = [shadow.execute(f).rsp for f in group][1]
            illegal = (rsp.status, rsp.cause) == (C.ST_TRAP, C.C_ILLEGAL)
            self.check(illegal != ok, f"case {n} (0x{cmd[0]:016x}): the model gives {rsp}, "
                                      f"the table {'OK' if ok else 'ILLEGAL'}")
            frames += group
        await self.send(frames)
