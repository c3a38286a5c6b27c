"""Scrubber: planted single-bit errors are corrected within one pass and
reported once (register file chapter, Scrubber; register chapter, Scrubber).

Every register is loaded with random data. Single-bit errors (one random bit
of the 72-bit stored word: data or check bit) are planted through the VRF
backdoor in random slots and random lanes, one slot with two lanes in error
where the configuration has more than one lane. Then:

- round 1: SCRUB_INTERVAL 0 (acts as the shortest interval, 16), enabled
  from position 0. After the first completed pass: every planted word is
  stored clean with the model's data (backdoor against the SECDED code of
  the common cells chapter); the write-back of each planted slot came
  after its first scrub read and before its second one (corrected within
  one pass, from the scrub watch); SCRUB_CE and SAF_CNT(1) equal the number
  of planted slots (one report per walk read with a corrected lane word);
  SAF_SYND bit 1, SAF_LEVEL 1, SAF_FIRST = VALID, SRC 1, the lowest lane of
  the lowest planted slot, SUB 1 (the walk alone); SCRUB_UE 0, UE_SLOT not
  valid. After one more pass the counts are unchanged (reported once).
- round 2: SCRUB_INTERVAL 16, new errors planted while the scrubber runs;
  the same checks after the pass that follows, and the stored words of
  every slot are clean at the end.
- the first pass lasts at most NSLOT x 16 + SCRUB_WAIT_LIMIT cycles plus
  one write wait per planted slot (from the scrub watch).

Every response and the end-of-test register dump against the model (the
scrubber changes no value)."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import scrub as S


@pyuvm.test()
class TestScrubCe(OgvScrubBase):
    def pick(self, rng, n, avoid=()):
        slots = rng.sample([s for s in range(self.nslot) if s not in avoid], n)
        planted = {}
        for s in slots:
            planted[s] = {rng.randrange(self.g.nlanes)}
        if self.g.nlanes > 1:
            s = slots[0]
            planted[s] |= set(rng.sample(range(self.g.nlanes), 2))
        return planted

    async def plant_all(self, rng, planted):
        """Plant every error; returns slot -> cycle after its last flip."""
        when = {}
        for s, lanes in planted.items():
            for ln in lanes:
                await self.plant(s, ln, 1, rng)
            when[s] = self.swatch.cycle
        return when

    async def round(self, label, planted, base_ce, base_cnt, when, t_on):
        # within one pass of the later of the plant and the enable, every
        # planted slot has been read and written back (one write wait each)
        start = max(max(when.values()), t_on)
        end = start + S.pass_bound(self.g, 16) + 16 * len(planted) + 32
        if self.swatch.cycle < end:
            await self.cycles(end - self.swatch.cycle)
        for s, lanes in sorted(planted.items()):
            for ln in sorted(lanes):
                self.check_clean(s, ln, f"{label}: after one pass")
            reads = self.swatch.reads_of(s, since=when[s])
            if not self.check(reads, f"{label}: slot {s} never read by the scrubber"):
                continue
            r0 = reads[0]
            r1 = reads[1] if len(reads) > 1 else None
            wb = [(c, m) for c, m, rst in self.swatch.writes_of(s, since=r0)
                  if not rst and (r1 is None or c < r1)]
            mask = sum(1 << ln for ln in lanes)
            self.check(any(m & mask == mask for _, m in wb),
                       f"{label}: slot {s}: no write of lanes 0x{mask:x} between its "
                       f"scrub read at {r0} and {'its next one at ' + str(r1) if r1 else 'now'}"
                       f" (writes {wb})")
        st = await self.scrub_status()
        ce, ue = await self.saf_counts()
        n = len(planted)
        self.check(st["ce"] == base_ce + n, f"{label}: SCRUB_CE {st['ce']}, expected "
                                            f"{base_ce + n}")
        self.check(ce == base_cnt + n, f"{label}: SAF_CNT(1) {ce}, expected {base_cnt + n}")
        self.check(st["ue"] == 0 and ue == 0 and not st["ue_valid"],
                   f"{label}: SCRUB_UE {st['ue']}, SAF_CNT(2) {ue}, UE_SLOT 0x"
                   f"{st['ue_raw']:x}: expected 0, 0, not valid")
        # reported once: another pass adds nothing
        await self.wait_passes(st["passes"] + 1, 4 * S.pass_bound(self.g, 16), label)
        st2 = await self.scrub_status()
        ce2, _ = await self.saf_counts()
        self.check(st2["ce"] == st["ce"] and ce2 == ce,
                   f"{label}: one more pass: SCRUB_CE {st['ce']} -> {st2['ce']}, SAF_CNT(1) "
                   f"{ce} -> {ce2}: expected unchanged (reported once)")
        return st2["ce"], ce2

    async def body(self):
        rng = self.cfg.rng("scrubce")
        await self.fill_registers(rng)
        # ---- round 1: planted before the enable, interval 0 (acts as 16)
        planted = self.pick(rng, 5 if self.g.nlanes > 1 else 4)
        when = await self.plant_all(rng, planted)
        ce, _ = await self.saf_counts()
        self.check(ce == 0, f"SAF_CNT(1) {ce} before the scrubber ran, expected 0")
        self.swatch.clear()
        t0 = self.swatch.cycle
        await self.scrub_config(True, 0)
        t_on = self.swatch.cycle
        st = await self.wait_passes(1, 4 * S.pass_bound(self.g, 0), "round 1 first pass")
        # first pass: from the first scrub read to the read of the last slot
        reads = [c for c, s in self.swatch.scrub_reads if c >= t0]
        last = [c for c, s in self.swatch.scrub_reads if s == self.nslot - 1 and c >= t0]
        if self.check(reads and last, "round 1: scrub reads of the first pass not seen"):
            first = [c for c, s in self.swatch.scrub_reads if s == 0 and c >= t0][0]
            dur = last[0] - first
            bound = (self.nslot - 1) * S.MIN_INTERVAL + S.WAIT_LIMIT + 16 * len(planted)
            self.logger.info(f"round 1: slot 0 read at {first}, slot {self.nslot - 1} at "
                             f"{last[0]}: {dur} cycles (bound {bound})")
            self.check(dur <= bound, f"round 1: first pass from slot 0 to slot "
                                     f"{self.nslot - 1} took {dur} cycles, bound {bound}")
        lo = min(planted)
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = (C.SAF_FIRST_VALID | C.FS_ECC_CE | (min(planted[lo]) << C.SAF_LANE_LSB)
               | S.SAF_FIRST_SUB)
        self.check(first == exp, f"SAF_FIRST 0x{first:08x}, expected 0x{exp:08x} (first "
                                 f"planted slot {lo}, lowest lane, scrubber)")
        synd = await self.reg_read(C.REG_SAF_SYND)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(synd == 1 << C.FS_ECC_CE and lvl == 1,
                   f"SAF_SYND 0x{synd:x}, SAF_LEVEL {lvl}: expected 0x2 and 1")
        sce, sc = await self.round("round 1", planted, 0, 0, when, t_on)
        # ---- round 2: interval 16, planted while the scrubber runs
        await self.scrub_config(True, 16)
        planted2 = self.pick(rng, 4)
        when2 = await self.plant_all(rng, planted2)
        await self.round("round 2", planted2, sce, sc, when2, 0)
        for s in range(self.nslot):
            for ln in range(self.g.nlanes):
                self.check_clean(s, ln, "end")
