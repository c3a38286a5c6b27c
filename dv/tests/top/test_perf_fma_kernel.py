"""Performance: register-resident FP32 FMA kernel with eight independent
accumulators (MACC into v0..v7, LMUL 1, VL = VLMAX) over 1,000 instructions.
FMAs per cycle = executed FP32 FMAs / cycles from the first command beat to the
last response; the specification's target is at least 15 in the main
configuration (a miss is a failing check). The safety-monitor configuration
has no target; its figure is printed.

The same kernel then runs with an FP trap enabled (SETTRAP with the
divide-by-zero enable, which an FMA never raises): every instruction may trap,
so every destination beat is saved in the history buffer and freed at commit.
That figure is printed (the requirements give it no target); every response
must still be OK."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

N_INSTR = 1000
TARGET = 15.0


@pyuvm.test()
class TestPerfFmaKernel(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def kernel(self, label):
        vl = self.g.vlen // 32
        self.probe.clear()
        frames = [E.fma(C.MACC, k % 8, 8, 9) for k in range(N_INSTR)]
        await self.send(frames)
        await self.drain()
        p = self.probe
        cycles = p.rsp_cycles[-1] - p.cmd_cycles[0] + 1
        rate = N_INSTR * vl / cycles
        self.logger.info(f"FMA kernel ({label}): {N_INSTR} instructions x {vl} FP32 FMAs "
                         f"in {cycles} cycles = {rate:.2f} FMAs/cycle")
        return rate

    async def body(self):
        vl = self.g.vlen // 32
        await self.send([E.setvl(vl, 32, 1), E.load(8, 0x1000), E.load(9, 0x2000)])
        await self.drain()
        rate = await self.kernel("traps disabled")
        if self.cfg.config_id == 0:
            self.perf_check("fp32_fma_per_cycle", rate, f">= {TARGET}", rate >= TARGET)
        else:
            self.perf.append(("fp32_fma_per_cycle", rate, "none (safety-monitor)", True))
        await self.send([E.settrap(C.DZ)])
        await self.drain()
        rate = await self.kernel("DZ trap enabled, every destination saved")
        self.perf.append(("fp32_fma_per_cycle_trap_enabled", rate, "none (printed)", True))
