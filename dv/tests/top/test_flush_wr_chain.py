"""A trap on a chained load -> FMA -> store sequence while the store has
read its first beat (the requirements' first corner case), with younger
writers behind it (MVVV into v8, a load into v24), under random AXI
back-pressure and read latency. Rounds alternate the trapping instruction:
the FMA (y = a * x + y, LMUL 8 or 4, NV enabled, a signaling NaN in x at an
element of its last beats) or the load of x (its element k in the last
beats lies in an MPU hole: LOAD_PERM; its earlier beats are written and
chained into the FMA and the store). Expected, from the reference model:
TRAP with the lowest element, every younger command FLUSHED, every
register as before the trap (register dump after each round, compared with
the model), the store never on AXI (no AW, no W byte in its range), and
the write watch's rules (one flush, only restores on the bank write ports
from the flush to the TRAP response). Precondition, checked on the store
path's read events: the store read a beat of y before the TRAP response in
at least two thirds of the rounds (each round logs it)."""

import pyuvm

from env.ogv_flush_wr_base import HOLE, ONE, SNAN, OgvFlushWrBase
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

A32 = 0x3FC00000  # 1.5


@pyuvm.test()
class TestFlushWrChain(OgvFlushWrBase):
    QUIET = False
    BUS_WATCH = True
    ROUNDS = 12

    async def body(self):
        await self.setup_mpu()
        rng = self.cfg.rng("flush_wr_chain")
        g = self.g
        met = 0
        for r in range(self.ROUNDS):
            variant = "fma" if r % 2 == 0 else "load"
            lmul = 8 if r % 4 < 2 else 4
            vl = lmul * g.vlen // 32
            nbytes = vl * 4
            k = vl - 1 - rng.randrange(max(1, vl // 4))  # in the last beats
            old = 0x10000 + (r * 0x1000) % 0xC000
            st = 0x30000 + r * 0x400
            y = [0x3F000000 + rng.randrange(1 << 24) for _ in range(vl)]  # 0.5 to 2
            self.set_memory(old + 0x800, pack(y, 32))
            await self.send([E.setvl(vl, 32, lmul), E.load(0, old), E.load(8, old + 0x400),
                             E.load(16, old + 0x800), E.load(24, old + 0xC00), E.fence()])
            await self.drain()
            if variant == "fma":
                x = [ONE[32] + rng.randrange(1 << 20) for _ in range(vl)]
                x[k] = SNAN[32]
                xaddr = 0x8000
                self.set_memory(xaddr, pack(x, 32))
            else:
                xaddr = HOLE - 4 * k  # elements k and above are in the hole
            self.env.mem.rd.latency = rng.randint(4, 40)
            ht = 0x3000 + r
            hf, hl = (ht, ht + 0x100) if variant == "fma" else (ht + 0x100, ht)
            frames = [E.settrap(C.NV if variant == "fma" else 0),
                      E.load(0, xaddr, htag=hl),
                      E.fma(C.MACC, 16, 0, 0, fmt=C.FP32, scalar=A32, htag=hf),
                      E.store(16, st, htag=ht + 0x200),
                      E.misc(C.MVVV, 8, 0, 24, htag=ht + 0x300),
                      E.load(24, 0x20000 + r * 0x400, htag=ht + 0x400),
                      E.settrap(0)]
            self.ww.clear()
            self.watch.clear()
            await self.send(frames)
            await self.drain()
            self.env.mem.rd.latency = self.cfg.rd_latency
            self.check_not_written(st, nbytes, f"round {r}: FLUSHED store 0x{ht + 0x200:x}")
            label = f"round {r} ({variant} traps, LMUL {lmul}, element {k})"
            t_rsp = self.ww.rsp_cycle(ht)
            self.check_flush_rules(label, ht)
            ys = self.slots(16, lmul)
            early = [c for c, s in self.ww.st_reads if s in ys and t_rsp is not None
                     and c < t_rsp]
            met += bool(early)
            self.logger.info(f"{label}: {len(early)} store-data beats read before the TRAP "
                             f"response")
            await self.check_vrf_now(label)
        self.check_precondition(3 * met >= 2 * self.ROUNDS,
                                f"the store read a beat before the TRAP response in only "
                                f"{met} of {self.ROUNDS} rounds")
