"""Performance of FDOT4 (second-release targets of the specification, set
at the main configuration; the safety-monitor configuration prints its
figures):

- kernel: a register-resident FDOT4 kernel with eight independent
  accumulators (FDOT4 into v0..v7 from v8 and v9, LMUL 1, VL = VLMAX at
  SEW 32) over 1,000 instructions. FP8 products per cycle = 4 x VL x
  instructions / cycles from the first command beat to the last response
  (as the FP32 FMA kernel is measured); target at least 60. The same
  kernel in the vector-scalar form, and with an FP trap enabled (DZ, which
  FDOT4 never raises: every destination beat is saved in the history
  buffer), is printed.
- dependent accumulation: a chain of 64 FDOT4s accumulating into one
  register (VL = one beat of FP32 elements); in the steady state the
  responses come one link apart, cycles per link = (last response -
  response of link 16) / (links in between), as the dependent-FMA latency
  is measured; target at most 6 cycles.

Every response and the final register file are checked against the
reference model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_fp8_stim import dot_elem
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

N_INSTR = 1000
KERNEL_TARGET = 60.0
LATENCY_TARGET = 6.0
LINKS = 64


@pyuvm.test()
class TestPerfFdot4(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    async def kernel(self, label, scalar=None):
        vl = self.g.vlen // 32
        self.probe.clear()
        frames = [E.fdot4(k % 8, 8, 9, k % 2, k // 2 % 2, scalar=scalar)
                  for k in range(N_INSTR)]
        await self.send(frames)
        await self.drain()
        p = self.probe
        cycles = p.rsp_cycles[-1] - p.cmd_cycles[0] + 1
        rate = N_INSTR * 4 * vl / cycles
        self.logger.info(f"FDOT4 kernel ({label}): {N_INSTR} instructions x {4 * vl} FP8 "
                         f"products in {cycles} cycles = {rate:.2f} products/cycle")
        return rate

    async def chain(self):
        vl = self.g.beat_bytes * 8 // 32
        await self.send([E.setvl(vl, 32, 1), E.load(1, 0x3000), E.fence()])
        await self.drain()
        self.probe.clear()
        await self.send([E.fdot4(1, 8, 9, 0, 1) for _ in range(LINKS)])
        await self.drain()
        rsp = self.probe.rsp_cycles
        if not self.check(len(rsp) == LINKS, f"{len(rsp)} responses for {LINKS} links"):
            return None
        first = LINKS // 4
        gaps = [b - a for a, b in zip(rsp[first:], rsp[first + 1:])]
        per_link = (rsp[-1] - rsp[first]) / (LINKS - 1 - first)
        self.logger.info(f"FDOT4 dependent chain: {per_link:.2f} cycles per link over links "
                         f"{first}..{LINKS - 1} (gaps {min(gaps)}..{max(gaps)})")
        return per_link

    async def body(self):
        rng = self.cfg.rng("perf_fdot4")
        n = self.g.vlen // 32
        elems = [dot_elem(0, 1, rng, "random") for _ in range(n)]
        self.set_memory(0x1000, pack([e[0] for e in elems], 32))
        self.set_memory(0x2000, pack([e[1] for e in elems], 32))
        self.set_memory(0x3000, pack([e[2] for e in elems], 32))
        await self.send([E.setvl_any(4 * n, 8, 1), E.seg_load(8, 0x1000, sew=8),
                         E.seg_load(9, 0x2000, sew=8), E.setvl(n, 32, 1), E.fence()])
        await self.drain()
        main = self.cfg.config_id == 0
        rate = await self.kernel("vector-vector")
        if main:
            self.perf_check("fdot4_fp8_products_per_cycle", rate, f">= {KERNEL_TARGET}",
                            rate >= KERNEL_TARGET)
        else:
            self.perf.append(("fdot4_fp8_products_per_cycle", rate, "none (safety-monitor)",
                              True))
        rate = await self.kernel("vector-scalar", scalar=0x3C38B840)
        self.perf.append(("fdot4_fp8_products_per_cycle_vs", rate, "none (printed)", True))
        await self.send([E.settrap(C.DZ)])
        await self.drain()
        rate = await self.kernel("DZ trap enabled, every destination saved")
        self.perf.append(("fdot4_fp8_products_per_cycle_trap_enabled", rate, "none (printed)",
                          True))
        await self.send([E.settrap(0)])
        per_link = await self.chain()
        if per_link is not None:
            if main:
                self.perf_check("dependent_fdot4_cycles", per_link, f"<= {LATENCY_TARGET}",
                                per_link <= LATENCY_TARGET)
            else:
                self.perf.append(("dependent_fdot4_cycles", per_link, "none (safety-monitor)",
                                  True))
