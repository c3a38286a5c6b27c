"""Unit-stride loads and stores: SEW 16/32/64, LMUL 1..8, random and partial VL,
byte-unaligned bases, ranges crossing 4 KB boundaries, loads and stores that
start and end in one bus beat; under random AXI back-pressure and read latency.
Destinations are preloaded so tail-undisturbed elements are visible. The memory
returns read bursts of different IDs out of order and the write responses of
different stores out of order; the test checks that it did both. The B order
is not left to the memory's random latency: before the last group of one-beat
stores the test arms the memory's directed hold, so the first B completing
after it waits until a younger store's B (another AWID) has overtaken it."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import encode as E


@pyuvm.test()
class TestLdstUnit(OgvBaseTest):
    def configure(self, cfg):
        cfg.rd_latency = 6
        cfg.rd_jitter = 20

    async def hold_resolved(self, wr):
        """Wait until the directed B hold was overtaken or expired (its own
        limit bounds the wait)."""
        while wr.hold_pending:
            await RisingEdge(self.dut.clk)

    async def body(self):
        rng = self.cfg.rng("ldst")
        g = self.g
        frames = []
        for k in range(48):
            sew = rng.choice((16, 32, 64))
            lmul = rng.choice((1, 2, 4, 8))
            vlmax = lmul * g.vlen // sew
            vl = rng.choice((vlmax, vlmax, rng.randint(0, vlmax), 1))
            nbytes = vl * sew // 8
            if k % 4 == 0:   # cross a 4 KB boundary
                src = 0x1000 * rng.randint(1, 20) - rng.randint(1, max(1, nbytes))
            else:
                src = rng.randrange(0x100, 0x18000)
            if k % 4 == 1:
                dst = 0x1000 * rng.randint(24, 40) - rng.randint(1, max(1, nbytes))
            else:
                dst = rng.randrange(0x19000, 0x3E000 - 0x1000)
            reg = rng.randrange(0, 32, lmul)
            frames.append(E.setvl(vlmax, sew, lmul))
            frames.append(E.load(reg, rng.randrange(0x20000, 0x28000), sew=sew))  # old value
            frames.append(E.setvl(vl, sew, lmul))
            frames.append(E.load(reg, src, sew=sew))
            frames.append(E.store(reg, dst, sew=sew))
            if k % 8 == 7:
                frames.append(E.fence())
        # within one bus beat: short accesses at every offset of a beat
        bb = g.beat_bytes
        for off in range(0, bb, 3):
            frames.append(E.setvl(1, 16, 1))
            frames.append(E.load(1, 0x2C000 + off, sew=16))
            frames.append(E.store(1, 0x2D000 + bb - 2 - (off % (bb - 1)), sew=16))
        await self.send(frames)
        await self.drain()
        # one-beat stores to disjoint addresses back to back, one AWID per
        # store. The B of the first one is held until a younger B of another
        # ID has gone out: the stores are disjoint and no load follows them,
        # so a younger store always reaches AW and W with the held B
        # outstanding (also with the two writes in flight of the
        # safety-monitor configuration: the held B takes one). No other store
        # of the test writes this range (the random ones end below 0x3D200,
        # the VRF dumps start at 0x3E000), so no store of the group waits for
        # an older one, and the hold, which names the first store's address,
        # cannot catch a B of an earlier store still in flight.
        base = 0x3D800
        wr = self.env.mem.wr
        if wr.order == "reorder":
            wr.hold_next_b(addr=base)
        frames = [E.setvl(1, 64, 1)]
        for k in range(16):
            frames.append(E.store(2 + k % 4, base + 0x40 * k, sew=64))
        await self.send(frames)
        await self.drain()
        await self.guarded(self.hold_resolved(wr))
        # the loads must have met the reordering memory: bursts returned out
        # of AR order and R beats of different IDs interleaved; the stores
        # (one AWID per store-table entry) B responses out of order
        rd = self.env.mem.rd
        self.check(rd.order != "reorder" or (rd.reordered > 0 and rd.interleaved > 0),
                   f"memory did not reorder: {self.env.mem.order_summary()}")
        self.check(wr.order != "reorder" or wr.reordered > 0,
                   f"memory returned every B in order: {self.env.mem.order_summary()}")
        self.check(wr.order != "reorder" or wr.holds_overtaken == 1,
                   f"the held B was not overtaken by another ID ({wr.holds_expired} holds "
                   f"expired): {self.env.mem.order_summary()}")
