"""Base of the top-level scrubber tests: the base test plus the VRF backdoor
(ogv_vrf_backdoor), the scrub watch (ogv_scrub_watch) and the steps the
scrubber tests share: programming SCRUB_CTRL / SCRUB_INTERVAL through the
shadow set, reading the scrubber's status registers, planting single-bit
and double-bit errors in chosen lane words, checking that a lane word is
stored clean with the model's data (written back by the scrubber) or still
holds the planted word, and the safety manager's ECC registers.

Expected values: the register file contents from the instruction model,
the stored code word from the SECDED code of the common cells chapter
(dv/model/secded.py), the scrubber's counts from dv/model/scrub.py."""

from model import consts as C
from model import encode as E
from model import scrub as S
from model import secded

from .ogv_base_test import OgvBaseTest
from .ogv_scrub_watch import OgvScrubWatch
from .ogv_stim import pack
from .ogv_vrf_backdoor import OgvVrfBackdoor


class OgvScrubBase(OgvBaseTest):
    def build_phase(self):
        super().build_phase()
        self.swatch = OgvScrubWatch("swatch", self, self.dut, self.cfg)
        self.bd = None

    def backdoor(self):
        if self.bd is None:
            self.bd = OgvVrfBackdoor(self.dut, self.g)
        return self.bd

    @property
    def nslot(self):
        return S.nslot(self.g)

    def bpr(self):
        return self.g.vlen // (64 * self.g.nlanes)

    def reg_of_slot(self, slot):
        return divmod(slot, self.bpr())

    # ------------------------------------------------------------ registers
    async def scrub_config(self, en, cycles=None, apply=True):
        """Write the shadow SCRUB_CTRL (and SCRUB_INTERVAL) and apply them."""
        if cycles is not None:
            await self.reg_write(S.REG_SCRUB_INTERVAL, cycles)
        await self.reg_write(S.REG_SCRUB_CTRL, S.SCRUB_EN if en else 0)
        if apply:
            await self.shadow_apply()

    async def scrub_status(self):
        v = await self.reg_read(S.REG_SCRUB_STATUS)
        pos, passes = S.status_fields(v)
        ce = await self.reg_read(S.REG_SCRUB_CE)
        ue = await self.reg_read(S.REG_SCRUB_UE)
        uslot = await self.reg_read(S.REG_SCRUB_UE_SLOT)
        return dict(raw=v, pos=pos, passes=passes, ce=ce, ue=ue, ue_slot=uslot & 0xFFFF,
                    ue_valid=bool(uslot & S.UE_VALID), ue_raw=uslot)

    async def wait_passes(self, n, limit_cycles, label):
        """Poll SCRUB_STATUS until PASSES >= n; fails after limit_cycles."""
        start = self.probe.cycle
        while True:
            st = await self.scrub_status()
            if st["passes"] >= n:
                return st
            if self.probe.cycle - start > limit_cycles:
                self.fail(f"{label}: SCRUB_STATUS.PASSES {st['passes']} after "
                          f"{self.probe.cycle - start} cycles, expected >= {n}")
                return st
            await self.cycles(64)

    async def saf_counts(self):
        ce = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_CE)
        ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        return ce, ue

    async def saf_clear(self):
        for src in (C.FS_ECC_CE, C.FS_ECC_UE):
            await self.reg_write(C.REG_SAF_CNT0 + 4 * src, 0)
        await self.reg_write(C.REG_SAF_SYND, (1 << C.FS_ECC_CE) | (1 << C.FS_ECC_UE))
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)

    # ------------------------------------------------------------ planting
    def model_word(self, slot, lane):
        return secded.encode(S.lane_word(self.sb.model, slot, lane))

    async def plant(self, slot, lane, nbits, rng):
        """Flip nbits (1 or 2) random bits of the 72-bit stored word (data or
        check bits). Returns the planted stored word. The stored word must
        hold the model's data when planted (checked)."""
        bd = self.backdoor()
        bits = rng.sample(range(secded.DATA_W + 8), nbits)
        mask = 0
        for b in bits:
            mask |= 1 << b
        old, new = await bd.flip(slot, lane, mask)
        exp = self.model_word(slot, lane)
        self.check(old == exp, f"plant slot {slot} lane {lane}: stored word 0x{old:018x} "
                               f"before the flip, expected the model's 0x{exp:018x}")
        kind = secded.decode(new)[1]
        self.check(kind == ("ce" if nbits == 1 else "ue"),
                   f"plant slot {slot} lane {lane}: planted word decodes as {kind}")
        return new

    async def plant_raw(self, slot, lane, rng):
        """A single-bit error in the stored word whatever data it holds (for
        a plant while the model is ahead of the unit: commands already sent
        are in the model). The stored word must be clean before (checked)."""
        old, new = await self.backdoor().flip(slot, lane, 1 << rng.randrange(secded.DATA_W + 8))
        self.check(secded.is_clean(old), f"plant slot {slot} lane {lane}: stored word "
                                         f"0x{old:018x} not clean before the flip")
        return new

    def stored(self, slot, lane):
        return self.backdoor().peek(slot, lane)

    def check_clean(self, slot, lane, label):
        """The stored word is the model's data with its check bits."""
        got = self.stored(slot, lane)
        exp = self.model_word(slot, lane)
        return self.check(got == exp, f"{label}: slot {slot} lane {lane} stored 0x"
                                      f"{got if got is not None else 0:018x}, expected the "
                                      f"clean word 0x{exp:018x}")

    async def fill_registers(self, rng, base=0x8000):
        """Load random data into all 32 registers (SEW 64, LMUL 8), so every
        lane word holds a known non-trivial value; leaves SEW 64, LMUL 8."""
        vb = self.g.vreg_bytes
        vals = [rng.getrandbits(64) for _ in range(32 * vb // 8)]
        self.set_memory(base, pack(vals, 64))
        vlmax = 8 * self.g.vlen // 64
        frames = [E.setvl(vlmax, 64, 8)]
        for k, reg in enumerate((0, 8, 16, 24)):
            frames.append(E.load(reg, base + k * 8 * vb, sew=64))
        frames.append(E.fence())
        await self.send(frames)
        await self.drain()

    def check_phase(self):
        if self.swatch.missing:
            self.failures.append(self.swatch.missing)
        super().check_phase()

    # ------------------------------------------------------------ timing
    async def wait_scrub_read(self, slot, since, limit):
        """Cycle of the first scrub read of slot at or after since (polled
        every cycle), or None after limit cycles."""
        end = self.swatch.cycle + limit
        while self.swatch.cycle < end:
            r = self.swatch.reads_of(slot, since)
            if r:
                return r[0]
            await self.cycles(1)
        return None

    async def timed_frames(self, frames, slot, d, lead, interval=S.MIN_INTERVAL,
                           at_ref=None):
        """Send frames so that an event the caller expects `lead` cycles after
        the frames are released lands `d` cycles after the scrub read of
        slot (the unit idle otherwise, the walk at `interval`). The frames
        wait in the command source (paused) and are released in the cycle
        computed from the scrub read of an earlier slot: the walk reads one
        slot per interval. before_read() (optional coroutine) runs after the
        release and before the read. Returns (release cycle, predicted read
        cycle), or None when the walk was not seen."""
        k = (max(lead - d, 0) + 4) // interval + 2
        ref = (slot - k) % self.nslot
        src = self.env.driver.source
        src.pause = True
        await self.send(frames)
        t_ref = await self.wait_scrub_read(ref, self.swatch.cycle,
                                           (self.nslot + 2) * interval + S.WAIT_LIMIT)
        if t_ref is None:
            src.pause = False
            return None
        t_read = t_ref + k * interval
        release = t_read + d - lead
        if at_ref is not None:
            await at_ref()
        if release > self.swatch.cycle:
            await self.cycles(release - self.swatch.cycle)
        src.pause = False
        return release, t_read
