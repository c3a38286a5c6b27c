"""Performance: unit-stride FP32 axpy from memory (y = a * x + y, LMUL 8 strips:
load x, load y, vector-scalar MACC, store y) with a fixed 100-cycle read
latency and no back-pressure. R-beat busy fraction = R beats / cycles from the
first AR to the last R beat; target of the specification: >= 85% in the main
configuration (printed only in the safety-monitor configuration)."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

TARGET = 0.85
N_ELEM = 4096


@pyuvm.test()
class TestPerfAxpy(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.rd_latency = 100
        # the figure's memory has one fixed latency, so its bursts return in
        # AR order (test plan, Memory order)
        cfg.mem_order = "in_order"

    async def body(self):
        rng = self.cfg.rng("axpy")
        g = self.g
        vl = 8 * g.vlen // 32
        n = N_ELEM if self.cfg.config_id == 0 else N_ELEM // 4
        bx, by = 0x10000, 0x20000
        self.set_memory(bx, pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0)
                                  for _ in range(n)], 32))
        self.set_memory(by, pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0)
                                  for _ in range(n)], 32))
        a = 0x3FC00000
        frames = [E.setvl(vl, 32, 8)]
        for s in range(n // vl):
            gx, gy = (0, 8) if s % 2 == 0 else (16, 24)
            off = s * vl * 4
            frames += [E.load(gx, bx + off), E.load(gy, by + off),
                       E.fma(C.MACC, gy, 0, gx, scalar=a), E.store(gy, by + off)]
        self.probe.clear()
        await self.send(frames)
        await self.drain()
        p = self.probe
        window = p.r_cycles[-1] - p.ar_cycles[0] + 1
        busy = len(p.r_cycles) / window
        self.logger.info(f"axpy: {len(p.r_cycles)} R beats in {window} cycles "
                         f"(first AR to last R) = {100 * busy:.1f}% busy")
        if self.cfg.config_id == 0:
            self.perf_check("axpy_r_beat_busy", busy, f">= {TARGET}", busy >= TARGET)
        else:
            self.perf.append(("axpy_r_beat_busy", busy, "none (safety-monitor)", True))
