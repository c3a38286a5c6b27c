"""A younger instruction's writes are rolled back on a trap: an FMA that traps
on one element (enabled OF) is followed by an independent FMA into another
group, which issues behind it, starts before the trap is taken and writes
part of its destination before the flush. After the trap that destination
must hold its old value (the programming model's trap rules): the FLUSHED
instruction leaves no trace. The trapping FMA rewrites its destination with
the values it already holds (the same product computed first with the trap
disabled), so the test sees only the younger instruction's writes. This is
the shortest sequence of the random mix's failure in the safety-monitor
configuration (seed 12: a FLUSHED FMA behind a trapping one had written two
beats of its destination, which a later FMA and a store then read)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

ONE32, BIG32 = 0x3F800000, 0x7F7FFFFF


@pyuvm.test()
class TestTrapYoungerWrite(OgvBaseTest):
    async def body(self):
        g = self.g
        lmul = 8
        vlmax = lmul * g.vlen // 32
        k = vlmax // 2  # trapping element (BIG x BIG overflows)
        a = [ONE32] * vlmax
        a[k] = BIG32
        self.set_memory(0x4000, pack(a, 32))
        self.set_memory(0x6000, pack([ONE32] * vlmax, 32))
        frames = [E.setvl(vlmax, 32, lmul),
                  E.load(8, 0x4000), E.load(16, 0x6000),
                  E.fma(C.MUL, 0, 8, 8),                # OK: OF and NX, no trap enabled
                  E.fence(),                            # the queue is empty behind it
                  E.settrap(C.OF),
                  E.fma(C.MUL, 0, 8, 8, htag=0x10),     # TRAP FP at element k
                  E.fma(C.ADD, 24, 16, 16, htag=0x11),  # FLUSHED: v24..v31 keep zero
                  E.clrtrap(),
                  E.settrap(0)]
        await self.send(frames)
