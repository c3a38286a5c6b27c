"""Scrubber: reset and flush during a scrub (register file chapter, Scrubber,
Disable, reset and flush). The unit is quiet; the walk runs at interval 16.

Reset: a single-bit error is planted (VRF backdoor) and the core and
register resets are asserted one cycle after the scrub read of its slot
(the write-back under way), three times at the cycles 1, 2 and 3 after
the read. After each reset: SCRUB_CTRL 0, SCRUB_INTERVAL 0x100,
SCRUB_STATUS, SCRUB_CE, SCRUB_UE and SCRUB_UE_SLOT 0; no scrub read for
500 cycles (disabled); every stored word of the register file is the
cleared value (zero data, clean check bits: the clear after reset rewrote
every word); after enabling again the first scrub read is slot 0, and a
short command sequence runs against the model.

Flush: an older load whose first beat answers SLVERR (read latency 200)
traps; a younger FP64 FMA overwrites register R while the load waits (its
old value saved in the history buffer); a single-bit error is planted into
R's word after the FMA's write; the trap's history restore of that slot is
timed to land d = -1 .. 3 cycles after the slot's scrub read (calibrated,
measured from the scrub watch), so the scrubber holds a corrected copy of
the FMA's value for write-back while the restore writes the old one.
Checks: TRAP LOAD_SLVERR and FLUSHED responses (model), the stored word is
the restored old value (model, clean check bits) and no write of that lane
follows the restore; distances 0 to 2 reached (else failure); the register
dump against the model."""

import cocotb
import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import encode as E
from model import scrub as S


@pyuvm.test()
class TestScrubResetFlush(OgvScrubBase):
    def configure(self, cfg):
        cfg.quiet()

    async def check_reset_state(self, label):
        exp = {S.REG_SCRUB_CTRL: 0, S.REG_SCRUB_INTERVAL: S.IVL_RESET, S.REG_SCRUB_STATUS: 0,
               S.REG_SCRUB_CE: 0, S.REG_SCRUB_UE: 0, S.REG_SCRUB_UE_SLOT: 0}
        for a, v in exp.items():
            got = await self.reg_read(a)
            self.check(got == v, f"{label}: 0x{a:03x} reads 0x{got:08x}, expected 0x{v:08x}")
        n = len(self.swatch.scrub_reads)
        await self.cycles(500)
        self.check(len(self.swatch.scrub_reads) == n,
                   f"{label}: scrub reads after the reset with the scrubber disabled")
        for s in range(self.nslot):
            for ln in range(self.g.nlanes):
                w = self.stored(s, ln)
                if not self.check(w == 0, f"{label}: slot {s} lane {ln} stores 0x{w or 0:018x} "
                                          f"after the clear, expected 0"):
                    return

    async def reset_part(self, rng):
        g = self.g
        for k in (1, 2, 3):
            await self.fill_registers(rng)
            await self.scrub_config(True, 16)
            st = await self.scrub_status()
            slot = (st["pos"] + 6) % self.nslot
            lane = rng.randrange(g.nlanes)
            await self.plant(slot, lane, 1, rng)
            t = await self.wait_scrub_read(slot, self.swatch.cycle, 4 * 16 * self.nslot)
            if not self.check(t is not None, f"reset {k}: scrub read of slot {slot} not seen"):
                return
            if self.swatch.cycle < t + k:
                await self.cycles(t + k - self.swatch.cycle)
            await self.reset_dut(16)
            await self.check_reset_state(f"reset {k} cycles after the scrub read")
            t0 = self.swatch.cycle
            await self.scrub_config(True, 16)
            await self.cycles(64)
            first = [s for c, s in self.swatch.scrub_reads if c >= t0][:1]
            self.check(first == [0], f"reset {k}: first scrub read after the enable: {first}, "
                                     f"expected slot 0")
            n32 = g.vlen // 32
            await self.send([E.setvl(n32, 32, 1), E.load(4, 0x1000), E.load(5, 0x1400),
                             E.fma(C.MACC, 6, 4, 5), E.store(6, 0x21000 + 0x400 * k),
                             E.fence()])
            await self.drain()
            await self.scrub_config(False)

    async def flush_part(self, rng):
        g = self.g
        bb = g.beat_bytes
        await self.fill_registers(rng)
        await self.send([E.setvl(g.vlen // 64, 64, 1), E.fence()])
        await self.drain()
        self.env.mem.rd.latency = 200
        await self.scrub_config(True, 16)
        reached = {}
        base = 0x6000

        def frames_for(reg, n):
            addr = base + 0x200 * n
            self.set_read_error(addr - addr % bb, C.RESP_SLVERR)
            return [E.load(1, addr, sew=64, htag=0x100 + n),
                    E.fma(C.ADD, reg, 2, 3, fmt=C.FP64, htag=0x200 + n),
                    E.clrtrap(htag=0x300 + n)]

        async def plant_after_write(slot, lane, since):
            while True:
                w = [c for c, m, rst in self.swatch.writes_of(slot, since) if not rst]
                if w:
                    break
                await self.cycles(1)
            await self.plant_raw(slot, lane, rng)

        # calibrate: release -> restore write of the FMA's destination beat 0
        src = self.env.driver.source
        reg = 20
        slot = S.slot_of(g, reg, 0)
        src.pause = True
        await self.send(frames_for(reg, 0))
        await self.cycles(8)
        rel = self.swatch.cycle
        src.pause = False
        await self.drain()
        lead = []
        for b in range(self.bpr()):
            rs = [c for c, m, rst in self.swatch.writes_of(slot + b, rel) if rst]
            if not self.check(rs, f"calibration: no history restore of beat {b} seen"):
                return
            lead.append(rs[0] - rel)
        self.logger.info(f"release-to-restore distance per beat: {lead} cycles")
        n = 1
        for d in (-1, 0, 1, 2, 3):
            want = d
            for _attempt in range(3):
                reg = 8 + n % 20
                beat = rng.randrange(self.bpr())
                slot = S.slot_of(g, reg, beat)
                lane = rng.randrange(g.nlanes)
                frames = frames_for(reg, n)
                n += 1
                task = cocotb.start_soon(plant_after_write(slot, lane, self.swatch.cycle))
                res = await self.timed_frames(frames, slot, want, lead[beat])
                await self.drain()
                await self.cycles(32)
                task.kill() if not task.done() else None
                if res is None:
                    self.fail(f"flush d={d}: the walk was not seen")
                    break
                release, _ = res
                rs = [c for c, m, rst in self.swatch.writes_of(slot, release) if rst]
                rd = self.swatch.reads_of(slot, release)
                if not rs or not rd:
                    self.fail(f"flush d={d}: restore {rs} / scrub read {rd} of slot {slot} "
                              f"not seen")
                    break
                r = min(rd, key=lambda c: abs(c - rs[0]))
                got = rs[0] - r
                reached[got] = reached.get(got, 0) + 1
                later = [(c, m) for c, m, rst in self.swatch.writes_of(slot, rs[0] + 1)
                         if m >> lane & 1 and c < r + 40]
                self.check(not later, f"flush d={got}: slot {slot} lane {lane} written after "
                                      f"the restore at {rs[0]}: {later} (a stale write-back)")
                self.check_clean(slot, lane, f"flush d={got} (slot {slot}, lane {lane})")
                if got == d:
                    break
                want += d - got
        self.logger.info(f"flush: restore - scrub read distances reached: "
                         f"{sorted(reached.items())}")
        for d in (0, 1, 2):
            self.check(reached.get(d, 0) > 0, f"scenario precondition not met: no restore "
                                              f"{d} cycles after the scrub read")
        self.env.mem.rd.latency = self.cfg.rd_latency
        await self.scrub_config(False)

    async def body(self):
        rng = self.cfg.rng("scrubrf")
        await self.reset_part(rng)
        await self.flush_part(rng)
