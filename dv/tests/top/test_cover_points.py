"""Directed cases of the test plan's cover points that the other tests do not
reach (test plan, Cover points): a vector command at VL 0 with LMUL 2 and SEW
32, LMUL 4 and SEW 16, LMUL 8 and SEW 64; the tininess cases of FP32 FMA
(tiny and exact, tiny and inexact, an exact product under the smallest normal
that rounds up to it and so is not tiny after rounding: NX without UF) and
of FP32 DIV (tiny and exact, tiny and inexact); and a FENCE taken on s_cmd
while store write bursts are open (sent once an AW of the older store has
been seen). Expected responses, memory and registers come from the reference
model through the scoreboard."""

import struct

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

FMT_OF_SEW = {16: C.FP16, 32: C.FP32, 64: C.FP64}

# FP32 MUL operands (a, b): tiny and exact, tiny and inexact, round up to the
# smallest normal (0x3F7FFFFE x 0x00800001 = (1 - 2^-46) x 2^-126)
MUL_A = [0x00000010, 0x00800001, 0x3F7FFFFE]
MUL_B = [0x3F800000, 0x3F000000, 0x00800001]
# FP32 DIV (VS2 / VS1): 0x10 / 1.0 (tiny and exact), 0x00800001 / 2.0 (tiny
# and inexact)
DIV_VS2 = [0x00000010, 0x00800001]
DIV_VS1 = [0x3F800000, 0x40000000]
AW_WAIT = 2000  # cycles to wait for the store's first AW


def _words(vals):
    return b"".join(struct.pack("<I", v) for v in vals)


@pyuvm.test()
class TestCoverPoints(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def count_aw(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            v, r = d.m_axi_awvalid.value, d.m_axi_awready.value
            if v.is_resolvable and r.is_resolvable and int(v) and int(r):
                self.aw_count += 1

    async def wait_aw(self, after):
        for _ in range(AW_WAIT):
            if self.aw_count > after:
                return True
            await RisingEdge(self.dut.clk)
        return False

    async def body(self):
        g = self.g
        self.aw_count = 0
        cocotb.start_soon(self.count_aw())
        # VL 0 at the three shapes no other test reaches
        frames = []
        for sew, lmul in ((32, 2), (16, 4), (64, 8)):
            frames += [E.setvl(0, sew, lmul),
                       E.fma(C.ADD, 0, lmul, 2 * lmul, fmt=FMT_OF_SEW[sew]),
                       E.load(0, 0x3000, sew=sew)]
        # tininess: operands loaded, products and quotients stored back
        self.set_memory(0x6000, _words(MUL_A))
        self.set_memory(0x6100, _words(MUL_B))
        self.set_memory(0x6200, _words(DIV_VS2))
        self.set_memory(0x6300, _words(DIV_VS1))
        frames += [E.setvl(len(MUL_A), 32, 1), E.load(1, 0x6000), E.load(2, 0x6100)]
        for n, rm in enumerate((C.RNE, C.RUP, C.RMM)):
            frames += [E.fma(C.MUL, 3, 1, 2, rm=rm), E.store(3, 0x6400 + 0x40 * n)]
        frames += [E.getflags(), E.clrflags(),
                   E.setvl(len(DIV_VS2), 32, 1), E.load(5, 0x6200), E.load(4, 0x6300),
                   E.div(C.DIV, 6, 4, 5), E.store(6, 0x6600), E.getflags()]
        await self.send(frames)
        await self.drain()
        # FENCE with store write bursts open: a store of a whole LMUL 8 group
        # (two bursts or more), the FENCE sent once its first AW is taken
        for n in range(3):
            vlmax = 8 * g.vlen // 64
            before = self.aw_count
            await self.send([E.setvl(vlmax, 64, 8), E.load(8, 0x8000 + 0x1000 * n, sew=64),
                             E.store(8, 0xC000 + 0x1000 * n, sew=64)])
            seen = await self.wait_aw(before)
            self.check(seen, f"no AW of the store within {AW_WAIT} cycles (round {n})")
            await self.send([E.fence(htag=0xF00 + n), E.getflags()])
            await self.drain()
