"""Performance of unit-stride segmented FP32 accesses (test plan, Segmented
and fault-only-first accesses): a fixed 100-cycle read latency, in-order
memory, no back-pressure.

Loads: a stream of segmented loads with NF = 2 (LMUL 4) and NF = 4 (LMUL
2), each of the full register span (8 registers), back to back over
consecutive memory, the spans rotating over v0, v8, v16 and v24. R-beat busy
fraction = R beats / cycles from the first AR handshake to the last R beat;
target of the specification: at least 0.70 in the main configuration.

Stores: the matching segmented stores (same NF and LMUL) of the loaded
spans, back to back to consecutive memory. W-beat busy fraction = W beats /
cycles from the first AW handshake to the last W beat; target at least 0.70.

In the safety-monitor configuration the figures are printed, not checked."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_seg_base import OgvSegBase
from env.ogv_stim import pack, rand_fp
from model import consts as C

TARGET = 0.70


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


@pyuvm.test()
class TestPerfSeg(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.quiet()
        cfg.rd_latency = 100
        cfg.mem_order = "in_order"

    async def w_probe(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            if _hi(d.m_axi_awvalid) and _hi(d.m_axi_awready):
                self.aw_cycles.append(c)
            if _hi(d.m_axi_wvalid) and _hi(d.m_axi_wready):
                self.w_cycles.append(c)

    def figure(self, name, value, config0_target):
        if self.cfg.config_id == 0:
            self.perf_check(name, value, f">= {config0_target}", value >= config0_target)
        else:
            self.perf.append((name, value, "none (safety-monitor)", True))

    async def body(self):
        rng = self.cfg.rng("perfseg")
        g = self.g
        n_strips = 16 if self.cfg.config_id == 0 else 8
        span = 8 * g.vreg_bytes
        src, dst = 0x4000, 0x20000
        self.set_memory(src, pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0)
                                   for _ in range(2 * n_strips * span // 4)], 32))
        self.aw_cycles, self.w_cycles = [], []
        cocotb.start_soon(self.w_probe())
        for nf, lmul in ((2, 4), (4, 2)):
            vl = self.vlmax(32, lmul)
            frames = [self.setvl(vl, 32, lmul)]
            for s in range(n_strips):
                frames.append(self.seg_load(8 * (s % 4), src + s * span, 32, nf))
            await self.send(frames)  # unmeasured: the groups are in place before
            await self.drain()
            self.probe.clear()
            await self.send(frames[1:])
            await self.drain()
            p = self.probe
            if not p.r_cycles or not p.ar_cycles:
                self.fail(f"segmented loads NF {nf}: no R beats")
                return
            window = p.r_cycles[-1] - p.ar_cycles[0] + 1
            busy = len(p.r_cycles) / window
            self.logger.info(f"segmented FP32 loads NF {nf}: {len(p.r_cycles)} R beats in "
                             f"{window} cycles (first AR to last R) = {100 * busy:.1f}% busy")
            self.figure(f"seg_load_nf{nf}_r_beat_busy", busy, TARGET)
            self.aw_cycles.clear()
            self.w_cycles.clear()
            frames = [self.seg_store(8 * (s % 4), dst + s * span, 32, nf)
                      for s in range(n_strips)]
            await self.send(frames)
            await self.drain()
            if not self.w_cycles or not self.aw_cycles:
                self.fail(f"segmented stores NF {nf}: no W beats")
                return
            window = self.w_cycles[-1] - self.aw_cycles[0] + 1
            busy = len(self.w_cycles) / window
            self.logger.info(f"segmented FP32 stores NF {nf}: {len(self.w_cycles)} W beats in "
                             f"{window} cycles (first AW to last W) = {100 * busy:.1f}% busy")
            self.figure(f"seg_store_nf{nf}_w_beat_busy", busy, TARGET)
