"""Reset in the middle of traffic: loads, FMAs and stores are in flight when
rst_ni is asserted; after reset the unit must be idle with the reset state
(VRF zero, VL 0, SEQ restarting at 0) and run a checked sequence. Memory
written by stores around the reset is taken as it is (the specification does
not define which of them completed); everything after reset is compared."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestResetTraffic(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("reset")
        g = self.g
        for rnd in range(3):
            vl = 8 * g.vlen // 32
            frames = [E.setvl(vl, 32, 8)]
            for s in range(6):
                frames += [E.load(0, 0x1000 + s * 0x400), E.load(8, 0x8000 + s * 0x400),
                           E.fma(C.MACC, 8, 0, 0), E.store(8, 0x18000 + s * 0x400)]
            await self.send(frames)
            await ClockCycles(self.dut.clk, rng.randint(5, 120))
            await self.reset_dut(cycles=rng.randint(1, 8))
            # memory after reset becomes the reference image
            self.sb.mem.data[:] = bytes(self.env.mem.mem)
            self.probe.last_progress = self.probe.cycle
        # after the last reset: a checked sequence from the reset state
        frames = [E.getflags(), E.setvl(g.vlen // 32, 32, 1), E.store(5, 0x30000),
                  E.load(5, 0x1003), E.fma(C.ADD, 6, 5, 5), E.store(6, 0x30100)]
        await self.send(frames)
