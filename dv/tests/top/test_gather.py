"""Indexed loads (gathers) at the top level. The index group is loaded from
memory just before the gather (the index read chains from the load), the
gathered group feeds an FMA and a store (chaining into consumers). Random
indexes: duplicates, descending runs, neighbours across 4 KB boundaries; SEW
16/32/64, LMUL 1..8, under random AXI back-pressure and read latency; a
gather waits for the older stores (a store to the gathered range precedes
it). Fault order: a SLVERR or DECERR on element a's beat with an MPU fault on
a later element b traps with the read error at a; the reverse (MPU fault on
the lower element) traps with LOAD_PERM at that element and no read of an
element at or above it reaches AR; several distances. A misaligned index
traps MISALIGNED, and so does a scatter with the same indexes. Younger
commands are FLUSHED until CLRTRAP. Expected responses, memory and VRF come
from the model."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import random_indexes
from model import consts as C
from model import encode as E

IDX = 0x30000   # index arrays
DATA_LO, DATA_HI = 0x1000, 0x2F000
BAD = 0x38000   # forbidden under the regions of the fault phase
ERR = 0x2E000   # beats here answer with a read error
RW = C.MPU_EN | C.MPU_RD | C.MPU_WR


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


@pyuvm.test()
class TestGather(OgvBaseTest):
    def configure(self, cfg):
        cfg.rd_latency = 6
        cfg.rd_jitter = 16
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    def indexes(self, rng, vl, nb):
        top = min(DATA_HI - DATA_LO, 1 << (8 * nb))  # an index is SEW bits wide
        return random_indexes(rng, vl, nb, top)

    def put_index(self, addr, vals, nb):
        self.set_memory(addr, b"".join(v.to_bytes(nb, "little") for v in vals))

    async def ar_monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            if _hi(d.m_axi_arvalid) and _hi(d.m_axi_arready):
                self.ar_addrs.append(int(d.m_axi_araddr.value))

    async def body(self):
        import cocotb
        rng = self.cfg.rng("gather")
        g = self.g
        self.ar_addrs = []
        cocotb.start_soon(self.ar_monitor())
        frames = []
        for n in range(24):
            sew = rng.choice((16, 32, 64))
            nb = sew // 8
            lmul = rng.choice((1, 2, 4, 8))
            vlmax = lmul * g.vlen // sew
            vl = rng.choice((vlmax, rng.randint(1, vlmax), 1))
            vals = self.indexes(rng, vl, nb)
            ia = IDX + 0x800 * (n % 8)
            self.put_index(ia, vals, nb)
            grp = list(range(0, 32, lmul))
            vs2, vd, vt = rng.sample(grp, 3)
            frames.append(E.setvl(vl, sew, lmul))
            if n % 3 == 0:
                # an older store into the gathered range: the gather waits for it
                frames.append(E.store(vt, DATA_LO + vals[0] - vals[0] % 64, sew=sew))
            frames.append(E.load(vs2, ia, sew=sew))
            frames.append(E.load(vd, DATA_LO, sew=sew, funct=C.LS_INDEXED, vs2=vs2))
            fmt = {64: C.FP64, 32: C.FP32, 16: C.FP16}[sew]
            frames.append(E.fma(C.ADD, vt, vd, vd, fmt=fmt))
            frames.append(E.store(vt, 0x28000 + 0x200 * (n % 16), sew=sew))
        await self.send(frames)
        await self.drain()

        # fault phase: regions [0, BAD) and [BAD + 0x4000, top) read-write
        regions = [(0x0, BAD - 1, RW), (BAD + 0x4000, self.cfg.mem_size - 1, RW)]
        await self.mpu_write(regions)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(regions)
        bb = g.beat_bytes
        vl = 8
        n = 0
        for a, b in ((0, 1), (0, 4), (2, 3), (1, 7), (3, 6)):
            for reverse in (False, True):
                n += 1
                vals = [0x100 + 0x40 * (vl - i) for i in range(vl)]
                k = 4 * n
                eb = ERR + k * bb
                resp = C.RESP_SLVERR if n % 2 else C.RESP_DECERR
                self.set_read_error(eb, resp)
                if reverse:
                    vals[a] = BAD + 0x100 * n - DATA_LO
                    vals[b] = eb - DATA_LO
                else:
                    vals[a] = eb - DATA_LO
                    vals[b] = BAD + 0x100 * n - DATA_LO
                ia = IDX + 0x100 * n
                self.put_index(ia, vals, 4)
                start = len(self.ar_addrs)
                await self.send([E.setvl(vl, 32, 1), E.load(8, ia, sew=32),
                                 E.load(16, DATA_LO, sew=32, funct=C.LS_INDEXED, vs2=8,
                                        htag=0x40 + n),
                                 E.store(16, 0x20000 + 0x100 * n, sew=32),
                                 E.clrtrap()])
                await self.drain()
                got = set(self.ar_addrs[start:])
                if reverse:
                    for i in range(a, vl):
                        self.check(DATA_LO + vals[i] not in got,
                                   f"a={a} b={b}: element {i} read after the permission fault")
        # misaligned element
        vals = [8 * i for i in range(vl)]
        vals[2] += 2
        self.put_index(IDX + 0x3000, vals, 4)
        await self.send([E.setvl(vl, 32, 1), E.load(8, IDX + 0x3000, sew=32),
                         E.load(16, DATA_LO, sew=32, funct=C.LS_INDEXED, vs2=8),
                         E.clrtrap(),
                         # the scatter with the same indexes
                         E.store(16, DATA_LO, sew=32, funct=C.LS_INDEXED, vs2=8),
                         E.clrtrap()])
        await self.drain()
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
