"""PERF_STALL counts issue stall cycles (register map, PERF_STALL; scoreboard
and issue chapter: a stall cycle is a cycle in which the issue register
holds a uop that does not issue). The test counts those cycles itself from
the two handshakes around the issue register: a uop enters it on the front
end's handshake into issue (``uop_dec``) and leaves it when it issues,
which is its allocation in the completion queue (``alloc``); the register
holds a uop while more have entered than left, and a cycle with a held uop
and no allocation is a stall. No flush happens in the workload, which runs
while the count is taken and has certain stalls: a chain of dependent FP64 MACCs
(each reads the previous result as its accumulator, so each waits for its
predecessor's result), behind loads of its operands. Expected: the
difference of two PERF_STALL reads, taken with the unit idle before and
after the workload, equals the counted cycles; the counted cycles are at
least one per dependent link (an FMA result cannot be forwarded in the
cycle after its producer issued) and fewer than the PERF_CYCLES difference."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

LINKS = 16


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


@pyuvm.test()
class TestPerfStall(OgvBaseTest):
    async def count_stalls(self, uop, alloc):
        held = 0  # uops in the issue register
        while True:
            await RisingEdge(self.dut.clk)
            enter = _hi(uop.valid) and _hi(uop.ready)
            leave = _hi(alloc.valid) and _hi(alloc.ready)
            if self.counting and held > 0 and not leave:
                self.stalls += 1
            held += int(enter) - int(leave)
            if held < 0:
                self.fail("an allocation with no uop in the issue register")
                held = 0

    async def body(self):
        try:
            uop = self.dut.uop_dec
            alloc = self.dut.alloc
            uop.valid.value, uop.ready.value, alloc.valid.value, alloc.ready.value  # noqa: B018
        except AttributeError:
            self.fail("cannot run: the handshakes uop_dec and alloc of ogv_top are not visible")
            return
        g = self.g
        vl = g.beat_bytes * 8 // 64
        self.stalls = 0
        self.counting = False
        cocotb.start_soon(self.count_stalls(uop, alloc))
        await self.send([E.setvl(vl, 64, 1), E.fence()])
        await self.drain()
        await self.cycles(20)
        stall0 = await self.reg_read(C.REG_PERF_STALL)
        cyc0 = await self.reg_read(C.REG_PERF_CYCLES)
        self.counting = True
        await self.send([E.load(8, 0x1000, sew=64), E.load(9, 0x2000, sew=64),
                         E.load(1, 0x3000, sew=64)]
                        + [E.fma(C.MACC, 1, 8, 9, fmt=C.FP64) for _ in range(LINKS)]
                        + [E.store(1, 0x4000, sew=64), E.fence()])
        await self.drain()
        await self.cycles(20)
        self.counting = False
        stall1 = await self.reg_read(C.REG_PERF_STALL)
        cyc1 = await self.reg_read(C.REG_PERF_CYCLES)
        delta = (stall1 - stall0) & 0xFFFF_FFFF
        cycles = (cyc1 - cyc0) & 0xFFFF_FFFF
        self.logger.info(f"PERF_STALL {stall0} -> {stall1} (+{delta}), counted stall cycles "
                         f"{self.stalls}, PERF_CYCLES +{cycles}")
        self.check(self.stalls >= LINKS - 1,
                   f"{self.stalls} stall cycles counted for {LINKS} dependent FMAs, "
                   f"expected at least {LINKS - 1}")
        self.check(delta == self.stalls,
                   f"PERF_STALL advanced by {delta}, expected the {self.stalls} stall cycles "
                   f"counted at the issue register")
        self.check(delta < cycles, f"PERF_STALL advanced by {delta} in {cycles} cycles")
