"""Scrubber: an instruction that writes the word between the scrub read and
the scrub write-back keeps its value (register file chapter, Scrubber,
Write-back: the no-newer-writer rule), arranged directly.

The unit is quiet (no back-pressure, fixed read latency) and the walk runs
at the shortest interval (16), so the scrub read of each slot comes at a
known cycle. Each trial plants a single-bit error in a random lane of a
random slot (VRF backdoor) and releases an FP64 FMA that overwrites the
slot's register so that its write of that slot lands d cycles after the
slot's scrub read (d = -2 .. 5; the release is computed from the scrub read
of an earlier slot and the FMA's release-to-write distance, calibrated
first; the distance reached is measured from the scrub watch). The window
is C0 (the read) to the write-back's grant (C2 in a quiet unit): a write
in C0, C1 or C2 must remove the lane from the write-back.

Checks per trial: the stored word afterwards is the FMA's result (model)
with clean check bits (backdoor against the SECDED code); no write of that
slot and lane, by any writer, follows the FMA's write (the scrubber wrote
nothing stale; the FMA's write is the slot's first write with a write
event, which a scrub write-back never has);
the response against the model. Over all trials: SAF_CNT(1) and SCRUB_CE
equal the number of trials whose FMA write came at or after the scrub read
(the others overwrote the error before it was read: no report), and the
distances 0, 1 and 2 were each reached (else the scenario was not tested:
failure). The end-of-test register dump against the model."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import encode as E
from model import scrub as S

DISTANCES = (-2, -1, 0, 1, 2, 3, 4, 5)
WINDOW = (0, 1, 2)


@pyuvm.test()
class TestScrubNewerWrite(OgvScrubBase):
    def configure(self, cfg):
        cfg.quiet()

    def first_write(self, slot, since):
        """First write of slot after since with a write event and every lane
        enabled: the FMA's (VL covers the whole register). A scrub write-back
        makes no write event (writeback network chapter, Writers and
        arbitration); its lane enables alone do not tell it apart, as with
        one lane a write-back of the corrected lane enables every lane."""
        full = (1 << self.g.nlanes) - 1
        w = [c for c, m in self.swatch.inst_writes_of(slot, since) if m == full]
        return w[0] if w else None

    async def body(self):
        rng = self.cfg.rng("newer")
        g = self.g
        bpr = self.bpr()
        await self.fill_registers(rng)
        await self.send([E.setvl(g.vlen // 64, 64, 1), E.fence()])
        await self.drain()
        await self.scrub_config(True, 16)
        # ---- calibrate the FMA's release-to-write distance
        src = self.env.driver.source
        lead = None
        for _ in range(2):
            src.pause = True
            await self.send([E.fma(C.ADD, 30, 1, 2, fmt=C.FP64)])
            await self.cycles(8)
            rel = self.swatch.cycle
            src.pause = False
            await self.drain()
            w = self.first_write(S.slot_of(g, 30, 0), rel)
            if w is None:
                self.fail("calibration: the FMA's write of v30 was not seen")
                return
            lead = w - rel
        self.logger.info(f"FMA release-to-write distance: {lead} cycles")
        reached = {}
        reported = 0
        regs = [r for r in range(3, 30)]
        rng.shuffle(regs)
        n = 0
        for d in DISTANCES:
            for rep in range(2):
                reg = regs[n % len(regs)]
                n += 1
                beat = rng.randrange(bpr)
                slot = S.slot_of(g, reg, beat)
                lane = rng.randrange(g.nlanes)
                a, b = rng.sample([r for r in range(32) if r != reg], 2)
                frames = [E.fma(C.RSUB, reg, a, b, fmt=C.FP64)]

                async def plant(slot=slot, lane=lane):
                    # the FMA is already in the model (sent, held in the source)
                    await self.plant_raw(slot, lane, rng)

                want = d
                for _attempt in range(3):
                    res = await self.timed_frames(frames, slot, want, lead, at_ref=plant)
                    await self.drain()
                    await self.cycles(32)
                    if res is None:
                        self.fail(f"d={d}: the walk was not seen")
                        break
                    release, _ = res
                    r = self.swatch.reads_of(slot, release - 64)
                    w = self.first_write(slot, release)
                    if not r or w is None:
                        self.fail(f"d={d}: scrub read {r} / FMA write {w} of slot {slot} "
                                  f"not seen")
                        break
                    # the read nearest the write
                    rd = min(r, key=lambda c: abs(c - w))
                    got = w - rd
                    if got >= 0:
                        reported += 1
                    reached[got] = reached.get(got, 0) + 1
                    later = [(c, m) for c, m, rst in self.swatch.writes_of(slot, w + 1)
                             if m >> lane & 1 and not rst and c < rd + 40]
                    self.check(not later, f"d={got}: slot {slot} lane {lane} written again "
                                          f"after the FMA's write at {w}: {later} (a stale "
                                          f"scrub write-back)")
                    self.check_clean(slot, lane, f"d={got} (slot {slot}, lane {lane})")
                    if got == d:
                        break
                    want += d - got  # correct the calibration and repeat the case
                    # another function, so the new value differs from the stored one
                    op = (C.ADD, C.MUL, C.SUB)[_attempt]
                    frames = [E.fma(op, reg, a, b, fmt=C.FP64)]
        self.logger.info(f"distances reached (FMA write - scrub read): {sorted(reached.items())}")
        for d in WINDOW:
            self.check_precondition(reached.get(d, 0) > 0,
                                    f"no trial wrote the word {d} cycles after its scrub read")
        await self.cycles(64)
        st = await self.scrub_status()
        ce, ue = await self.saf_counts()
        self.check(ce == reported and st["ce"] == reported,
                   f"SAF_CNT(1) {ce}, SCRUB_CE {st['ce']}: expected {reported} (one report per "
                   f"trial whose write came at or after the scrub read)")
        self.check(ue == 0, f"SAF_CNT(2) {ue}, expected 0")
        await self.scrub_config(False)

    def check_precondition(self, cond, what):
        return self.check(cond, f"scenario precondition not met: {what}")
