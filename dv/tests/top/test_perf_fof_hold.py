"""The front end's decode hold behind a fault-only-first load, in cycles
(command front end chapter, Fault-only-first hold; test plan: printed, no
target). A fixed 100-cycle read latency, in-order memory, no back-pressure.

Each case sends a load of v0 (ordinary, fault-only-first without a fault,
or fault-only-first trimming at a protected page) followed by an FP32 FMA
that does not read the load's data (v8 = v16 + v24) but depends on VL. The
bus watch gives the cycle of the FMA's first register-file write and of the
load's last R beat; the hold is the FMA's write cycle behind a
fault-only-first load minus its write cycle behind the ordinary load.
Checked: behind the ordinary load the FMA writes before the load's last R
beat (it is not held); behind a fault-only-first load it writes only after
the load's last R beat (held until the load's VL is known); a trimmed VL
reaches the FMA (its write count covers the trimmed VL only: the model, via
the register file). The figures are printed."""

import pyuvm

from env.ogv_bus_watch import OgvBusWatch
from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
PAGE = 0x18000
REGIONS = [(0x00000, PAGE - 1, RW), (PAGE + 0x1000, 0x3FFFF, RW)]


@pyuvm.test()
class TestPerfFofHold(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.quiet()
        cfg.rd_latency = 100
        cfg.mem_order = "in_order"

    def build_phase(self):
        super().build_phase()
        self.watch = OgvBusWatch("watch", self, self.dut, self.cfg)

    async def case(self, label, load):
        g = self.g
        bpr = g.vlen // (64 * g.nlanes)
        vl = self.vlmax(32, 1)
        await self.send([self.setvl(vl, 32, 1)])
        await self.drain()
        self.watch.clear()
        self.probe.clear()
        await self.send([load, E.fma(C.ADD, 8, 16, 24, fmt=C.FP32)])
        await self.drain()
        fma = self.watch.writes_to(set(range(8 * bpr, 9 * bpr)))
        r_last = self.probe.r_cycles[-1] if self.probe.r_cycles else None
        if not fma or r_last is None:
            self.fail(f"{label}: FMA writes {fma}, R beats {len(self.probe.r_cycles)}")
            return None, None
        w = fma[0][0] - self.watch.ar[0][0] if self.watch.ar else None
        self.logger.info(f"{label}: FMA first write {w} cycles after the load's AR, the "
                         f"load's last R beat {r_last - self.watch.ar[0][0]} cycles after it")
        return w, r_last - self.watch.ar[0][0]

    async def body(self):
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        await self.send(self.preload_frames())
        w_ord, r_ord = await self.case("ordinary load", self.seg_load(0, 0x4000, 32, 1))
        w_fof, r_fof = await self.case("fault-only-first, no fault",
                                       self.seg_load(0, 0x4000, 32, 1, fof=1))
        w_trim, r_trim = await self.case("fault-only-first, trimmed",
                                         self.seg_load(0, PAGE - 20, 32, 1, fof=1))
        if None in (w_ord, w_fof, w_trim):
            return
        self.check(w_ord < r_ord, f"behind an ordinary load the FMA wrote at {w_ord}, "
                                  f"after the load's last R beat ({r_ord}): held")
        self.check(w_fof > r_fof, f"behind a fault-only-first load the FMA wrote at {w_fof}, "
                                  f"before the load's last R beat ({r_fof}): not held")
        self.check(w_trim > r_trim, f"behind a trimming load the FMA wrote at {w_trim}, "
                                    f"before the load's last R beat ({r_trim}): not held")
        for name, w in (("fof_hold_cycles", w_fof), ("fof_hold_trim_cycles", w_trim)):
            self.perf.append((name, float(w - w_ord), "none (printed)", True))
            self.logger.info(f"decode hold behind a fault-only-first load ({name}): "
                             f"{w - w_ord} cycles")
        await self.check_vrf_now("after the hold cases")
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
