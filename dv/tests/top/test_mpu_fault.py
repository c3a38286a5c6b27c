"""Memory protection at the top level, regions programmed over AXI4-Lite.

1. Shadowing: region writes without SHADOW_APPLY do not reach the core
   (accesses the new regions forbid still complete OK) and read back from
   the shadow set; an apply requested while loads are in flight stays
   pending (STATUS.SHADOW_PEND = 1, IDLE = 0) and those loads run under the
   old (empty) region set; the set applies once the unit is idle.
2. Under the applied regions (read-write, read-only, write-only, enabled
   without permission, a disabled region with permissions, adjacent regions
   an element may span; 2 regions in the safety-monitor configuration):
   random unit-stride and strided loads and stores placed across region
   edges. A forbidden element traps with LOAD_PERM or STORE_PERM and the
   lowest faulting element (model); the destination keeps its old value,
   younger commands (a store to a permitted address) are FLUSHED until
   CLRTRAP and never reach memory. A W-channel monitor checks that
   no strobed byte outside a write-permitted region is ever written.
3. Disabling every region (applied at idle) permits every access again."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
RO = C.MPU_EN | C.MPU_RD
WO = C.MPU_EN | C.MPU_WR
REGIONS = [
    (0x01000, 0x17FFF, RW),
    (0x18000, 0x27FFF, RO),
    (0x30000, 0x30FFF, WO),
    (0x31000, 0x31FFF, C.MPU_EN),          # enabled, grants nothing
    (0x2C000, 0x2C0FF, RW),                # small island in a forbidden range
    (0x32000, 0x32FFF, C.MPU_RD | C.MPU_WR),  # not enabled: grants nothing
    (0x33000, 0x33FFF, RO),
    (0x34000, 0x34FFF, RW),                # adjacent to the read-only region below
]
NMPU = {0: 8, 1: 2}  # regions per configuration (configuration table)


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


@pyuvm.test()
class TestMpuFault(OgvBaseTest):
    def configure(self, cfg):
        cfg.cmd_gap = 0.0  # the batch of phase 1 keeps the unit busy throughout
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED})

    async def w_monitor(self):
        """Strobed bytes of every W beat, addressed from its burst's AW."""
        d = self.dut
        aws = []
        wq = []
        cur = None
        bb = self.g.beat_bytes
        while True:
            await RisingEdge(d.clk)
            if _hi(d.m_axi_awvalid) and _hi(d.m_axi_awready):
                aws.append((int(d.m_axi_awaddr.value), 1 << int(d.m_axi_awsize.value)))
            if _hi(d.m_axi_wvalid) and _hi(d.m_axi_wready):
                wq.append((int(d.m_axi_wstrb.value), _hi(d.m_axi_wlast)))
            while wq and (cur is not None or aws):
                strb, wl = wq.pop(0)
                if cur is None:
                    addr, size = aws.pop(0)
                    cur = [addr - addr % size, size]
                lane0 = cur[0] - cur[0] % bb
                for b in range(bb):
                    if strb >> b & 1:
                        self.written.append(lane0 + b)
                cur[0] += cur[1]
                if wl:
                    cur = None

    def check_written(self, regions):
        """Every byte written while regions were applied lies in a write region."""
        wr = [(b, lim) for b, lim, a in regions if a & C.MPU_EN and a & C.MPU_WR]
        bad = [a for a in self.written if not any(b <= a <= lim for b, lim in wr)]
        self.check(not bad, f"{len(bad)} bytes written outside write-permitted regions, "
                            f"first 0x{bad[0]:x}" if bad else "")
        self.written = []

    def access(self, rng, edges, nregs):
        """One random load or store across a region edge, then CLRTRAP."""
        g = self.g
        sew = rng.choice((16, 32, 64))
        nb = sew // 8
        lmul = rng.choice((1, 2, 4))
        vlmax = lmul * g.vlen // sew
        vl = rng.choice((vlmax, rng.randint(1, vlmax)))
        strided = rng.random() < 0.4
        stride = rng.choice((nb, 2 * nb, -nb, 0x100)) if strided else nb
        span = (vl - 1) * abs(stride) + nb
        edge = rng.choice(edges)
        first = edge - rng.randint(0, span)  # lowest byte address of the access
        base = first + ((vl - 1) * -stride if stride < 0 else 0)
        low = base + min(0, (vl - 1) * stride)
        if low < 0:
            base -= low
        base -= base % nb
        reg = rng.randrange(0, nregs, lmul)
        store = rng.random() < 0.5
        op = E.store if store else E.load
        kw = dict(funct=C.LS_STRIDED, stride=stride) if strided else {}
        return [E.setvl(vl, sew, lmul), op(reg, base, sew=sew, **kw),
                E.store(28, 0x2C000 + 0x10 * rng.randrange(8), sew=sew), E.clrtrap()]

    async def body(self):
        rng = self.cfg.rng("mpu")
        self.sb.log_all = True  # every command and its expected response in the log
        g = self.g
        cid = self.cfg.config_id
        self.written = []
        regions = REGIONS[:NMPU[cid]]
        cfg0 = await self.reg_read(C.REG_CFG0)
        self.check(cfg0 >> 24 == NMPU[cid], f"CFG0.NMPU {cfg0 >> 24}, expected {NMPU[cid]}")
        cocotb.start_soon(self.w_monitor())
        # ---- 1. shadow set written, not applied: nothing changes in the core
        await self.mpu_write(regions)
        for i, (b, lim, a) in enumerate(regions):
            off = C.REG_MPU_BASE0 + C.MPU_STRIDE * i
            got = [await self.reg_read(off + k) for k in (0, C.MPU_LIMIT_OFF, C.MPU_ATTR_OFF)]
            self.check(got == [b, lim, a], f"MPU region {i} reads {[hex(x) for x in got]}, "
                                           f"written {[hex(b), hex(lim), hex(a)]}")
        st = await self.reg_read(C.REG_STATUS)
        self.check(not st & C.STAT_SHADOW_PEND, f"SHADOW_PEND set without an apply: 0x{st:x}")
        frames = [E.setvl(g.vlen // 32, 32, 1)]
        for k in range(4):  # forbidden under the new regions, permitted now
            frames += [E.load(2 + k, 0x0200 + 0x40 * k, sew=32),
                       E.store(2 + k, 0x3A000 + 0x100 * k, sew=32)]
        await self.send(frames)
        await self.drain()
        # ---- an apply requested while loads are in flight waits for idle
        self.env.mem.rd.latency = 80
        batch = [E.load(8 + k % 8, 0x0400 + 0x80 * k, sew=32) for k in range(24)]
        batch += [E.store(8, 0x3B000, sew=32)]
        task = cocotb.start_soon(self.send(batch))
        while not self.sb.outstanding():
            await RisingEdge(self.dut.clk)
        await self.cycles(20)
        await self.reg_write(C.REG_CTRL, C.CTRL_SHADOW_APPLY)
        st = await self.reg_read(C.REG_STATUS)
        self.check(st & C.STAT_SHADOW_PEND and not st & C.STAT_IDLE,
                   f"STATUS 0x{st:x} with loads in flight after an apply request: "
                   f"expected SHADOW_PEND=1, IDLE=0")
        await task
        await self.drain()
        self.env.mem.rd.latency = self.cfg.rd_latency
        polls = await self.shadow_apply()  # a second request is harmless; wait for it
        self.logger.info(f"shadow set applied (SHADOW_PEND cleared after {polls} reads)")
        self.sb.model.mpu = self.mpu_model_regions(regions)
        self.check_written([(0, 0xFFFFFFFF, RW)])
        # ---- 2. accesses across region edges under the applied regions
        edges = sorted({e for b, lim, _ in regions for e in (b, lim + 1)})
        frames = []
        for _ in range(60):
            frames += self.access(rng, edges, 24)
        # directed: an element spanning read-write and read-only regions
        frames += [E.setvl(4, 64, 1), E.load(1, 0x17FF0 + 8, sew=64),
                   E.setvl(4, 32, 1),
                   E.load(1, 0x17FFC, sew=32, funct=C.LS_STRIDED, stride=4),
                   E.store(1, 0x17FF8, sew=32, htag=0x55), E.clrtrap(),
                   E.store(1, 0x17FF0, sew=32, funct=C.LS_STRIDED, stride=4, htag=0x56),
                   E.clrtrap(),
                   E.load(2, 0x17FFE, sew=32),  # element 0 spans both regions: readable
                   E.store(2, 0x17FFE, sew=32, htag=0x57), E.clrtrap()]
        await self.send(frames)
        await self.drain()
        self.check_written(regions)
        # ---- 3. no region enabled: every access is permitted
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
        frames = [E.setvl(g.vlen // 32, 32, 1), E.load(3, 0x0100, sew=32),
                  E.store(3, 0x3C000, sew=32), E.load(4, 0x31000, sew=32)]
        await self.send(frames)
