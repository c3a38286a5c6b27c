"""FDOT4 with every VL from 0 to VLMAX (VL counts dot products at SEW 32)
at LMUL 1, 2, 4 and 8: the FP8 sources are loaded at SEW 8 once per LMUL,
the accumulator group is reloaded before each FDOT4 and stored whole after
it, so elements below VL (results), at or above VL (tail-undisturbed) and
the beats past VL are compared with the reference model. Format pair,
rounding mode (static and dynamic) and form (vector-vector, vector-scalar)
are drawn per instruction."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fp8_stim import OgvFdot4Sweep


@pyuvm.test()
class TestFdot4VlLmul(OgvBaseTest):
    async def body(self):
        s = OgvFdot4Sweep(self, "fdot4_vl_lmul")
        for k, lmul in enumerate((1, 2, 4, 8)):
            # the groups rotate so that every register is a source or destination
            regs = [(0, 8, 16), (8, 16, 24), (16, 24, 0), (24, 0, 8)][k]
            s.vl_walk(lmul, regs=regs)
        self.logger.info(f"{s.count} FDOT4 instructions")
        await self.send(s.frames)
