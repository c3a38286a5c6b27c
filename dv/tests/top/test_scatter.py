"""Indexed stores (scatters) at the top level. The index group is loaded from
memory just before the scatter (the index read chains from the load) and the
data group is produced by an FMA (the data read chains from it). Random
indexes: duplicates and many elements to a few addresses (the higher element
is the value left in memory), descending runs, neighbours across 4 KB
boundaries; SEW 16/32/64, LMUL 1..8, under random AXI back-pressure; a
gather and a unit-stride load after a scatter read what it wrote (loads wait
for the older scatter). Faults: an element outside the write-permitted
regions traps STORE_PERM at that element, a misaligned element traps
MISALIGNED; the scatter writes nothing and a younger store is FLUSHED until
CLRTRAP. A B error after commit gives a BUS_ERROR response. Expected
responses, memory and VRF come from the model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import random_indexes
from model import consts as C
from model import encode as E

IDX = 0x30000   # index arrays
DATA_LO, DATA_HI = 0x1000, 0x2F000
BAD = 0x38000   # not writable under the regions of the fault phase
RW = C.MPU_EN | C.MPU_RD | C.MPU_WR


@pyuvm.test()
class TestScatter(OgvBaseTest):
    def configure(self, cfg):
        cfg.rd_latency = 6
        cfg.rd_jitter = 16
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    def indexes(self, rng, vl, nb):
        top = min(DATA_HI - DATA_LO, 1 << (8 * nb))  # an index is SEW bits wide
        return random_indexes(rng, vl, nb, top, crowd=True)

    def put_index(self, addr, vals, nb):
        self.set_memory(addr, b"".join(v.to_bytes(nb, "little") for v in vals))

    async def body(self):
        rng = self.cfg.rng("scatter")
        g = self.g
        frames = []
        for n in range(24):
            sew = rng.choice((16, 32, 64))
            nb = sew // 8
            fmt = {64: C.FP64, 32: C.FP32, 16: C.FP16}[sew]
            lmul = rng.choice((1, 2, 4, 8))
            vlmax = lmul * g.vlen // sew
            vl = rng.choice((vlmax, rng.randint(1, vlmax), 1))
            vals = self.indexes(rng, vl, nb)
            ia = IDX + 0x800 * (n % 8)
            self.put_index(ia, vals, nb)
            vs2, vd, vt = rng.sample(list(range(0, 32, lmul)), 3)
            frames.append(E.setvl(vl, sew, lmul))
            frames.append(E.load(vs2, ia, sew=sew))
            frames.append(E.load(vt, DATA_LO + 0x100 * n, sew=sew))
            frames.append(E.fma(C.ADD, vd, vt, vt, fmt=fmt))
            frames.append(E.store(vd, DATA_LO, sew=sew, funct=C.LS_INDEXED, vs2=vs2))
            if n % 2 == 0:
                frames.append(E.load(vt, DATA_LO, sew=sew, funct=C.LS_INDEXED, vs2=vs2))
            if n % 3 == 0:
                frames.append(E.load(vt, DATA_LO + vals[-1] - vals[-1] % 64, sew=sew))
        await self.send(frames)
        await self.drain()

        # fault phase: writes permitted in [0, BAD) and [BAD + 0x4000, top)
        regions = [(0x0, BAD - 1, RW), (BAD + 0x4000, self.cfg.mem_size - 1, RW)]
        await self.mpu_write(regions)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(regions)
        vl = 8
        for n, f in enumerate((0, 1, 3, 7)):
            for mis in (False, True):
                vals = [0x200 + 0x40 * (vl - i) for i in range(vl)]
                if mis:
                    vals[f] += 2
                else:
                    vals[f] = BAD + 0x100 * n - DATA_LO
                if f + 1 < vl:
                    vals[f + 1] = BAD - DATA_LO  # a later fault does not hide the lower one
                ia = IDX + 0x100 * (2 * n + mis)
                self.put_index(ia, vals, 4)
                await self.send([E.setvl(vl, 32, 1), E.load(8, ia, sew=32),
                                 E.store(16, DATA_LO, sew=32, funct=C.LS_INDEXED, vs2=8,
                                         htag=0x50 + n),
                                 E.store(16, 0x20000 + 0x100 * n, sew=32),
                                 E.clrtrap()])
                await self.drain()
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []

        # B error after commit: a BUS_ERROR response follows the scatter's OK
        bb = g.beat_bytes
        vals = [0x400, 0x2000, 0x400 + 8, 0x3000]
        self.set_write_error(DATA_LO + 0x2000 - (DATA_LO + 0x2000) % bb, C.RESP_SLVERR)
        self.put_index(IDX + 0x2000, vals, 4)
        await self.send([E.setvl(4, 32, 1), E.load(8, IDX + 0x2000, sew=32),
                         E.store(16, DATA_LO, sew=32, funct=C.LS_INDEXED, vs2=8, htag=0x66),
                         E.fence()])
        await self.drain()
