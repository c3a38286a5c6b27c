"""A software loop of fault-only-first loads that walks an array up to a
protected page, the way a string routine would: each iteration sets AVL to
the elements left, loads a strip with a fault-only-first load, waits for its
response and takes the strip's length from RESULT (the host reads it from
the design's response, not from the model), stores the strip to an output
array and advances. The last strip below the page trims there (no trap;
exactly one trimmed strip per walk is checked), and the next iteration's
load, whose first segment reaches the page, traps (LOAD_PERM, ELEM 0),
which ends the walk. Walks: SEW 32 from an element-aligned base, SEW 16 from an odd
base (an element straddles the page), NF 2 segments of SEW 8, and NF 3
segments of SEW 64. Checked: the number of elements walked equals the
distance to the page worked out here, every RESULT equals the model's, the
output array and the registers equal the model's.

MPU regions: [0, 0x17FFF] and [0x19000, 0x3FFFF] read-write; the page
0x18000 is protected."""

import pyuvm
from pyuvm import uvm_subscriber

from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
PAGE = 0x18000
REGIONS = [(0x00000, PAGE - 1, RW), (PAGE + 0x1000, 0x3FFFF, RW)]


class RspTap(uvm_subscriber):
    """Keeps the design's responses by host tag."""

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.by_htag = {}

    def write(self, rsp):
        self.by_htag[rsp.htag] = rsp


@pyuvm.test()
class TestFofWalk(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 16

    def build_phase(self):
        super().build_phase()
        self.tap = RspTap("tap", self)

    def connect_phase(self):
        self.env.rsp_mon.ap.connect(self.tap.analysis_export)

    async def wait_rsp(self, htag, limit=20000):
        t0 = self.probe.cycle
        while htag not in self.tap.by_htag:
            if self.probe.cycle - t0 > limit:
                self.fail(f"no response with host tag 0x{htag:x} in {limit} cycles")
                return None
            await self.cycles(1)
        return self.tap.by_htag.pop(htag)

    async def walk(self, label, start, sew, nf, lmul, out):
        nb = sew // 8
        seg_b = nf * nb
        want = (PAGE - start) // seg_b  # segments wholly below the page
        total = 10 * want  # more than the walk can reach: it stops at the page
        done = 0
        p = start
        it = 0
        trims = 0
        while True:
            htag = 0x100 + it
            avl = min(total - done, 0xFFFF)
            frames = [E.setvl_any(avl, sew, lmul, supp=1),
                      self.seg_load(8, p, sew, nf, fof=1, htag=htag)]
            pred = self.predict(frames)[1]
            await self.send(frames)
            r = await self.wait_rsp(htag)
            if r is None:
                return
            if r.status != C.ST_OK:
                self.check((r.status, r.cause, r.elem) == (C.ST_TRAP, C.C_LOAD_PERM, 0),
                           f"{label}: the walk ends with {r}, expected TRAP LOAD_PERM 0")
                self.check(p >= PAGE - seg_b + 1 and p < PAGE + 1,
                           f"{label}: the trapping strip starts at 0x{p:x}")
                await self.send([E.clrtrap()])
                break
            n = r.result
            self.check(pred is not None and n == pred.result,
                       f"{label}: RESULT {n}, model {pred}")
            vlmax = self.vlmax(sew, lmul)
            self.check(0 < n <= min(avl, vlmax), f"{label}: RESULT {n} out of range")
            await self.send([self.seg_store(8, out + done * seg_b, sew, nf)])
            done += n
            p += n * seg_b
            it += 1
            trims += n < min(avl, vlmax)
            if it > 4 * want + 8:
                self.fail(f"{label}: the walk did not stop at the page")
                break
        self.check(done == want, f"{label}: walked {done} segments, {want} lie below the "
                                 f"page")
        self.check(trims == 1, f"{label}: {trims} trimmed strips, expected one (the last "
                               f"below the page)")
        self.logger.info(f"walk {label}: {done} segments in {it + 1} strips")
        await self.drain()
        await self.check_vrf_now(label)

    async def body(self):
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        await self.send(self.preload_frames())
        # the starts make the last strip below the page trim in both
        # configurations (a strip that starts on the page traps)
        await self.walk("SEW 32", PAGE - 0xA44, 32, 1, 2, 0x20000)
        await self.walk("SEW 16 odd base", PAGE - 0x7C7, 16, 1, 4, 0x22000)
        await self.walk("NF 2 SEW 8", PAGE - 0x333, 8, 2, 1, 0x24000)
        await self.walk("NF 3 SEW 64", PAGE - 0x935, 64, 3, 2, 0x26000)
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
