"""Scrubber in a random mix at its shortest interval (register file chapter,
Scrubber): the random command mix of the random-mix tests (FMA, DIV, MISC,
loads, stores, gathers, scatters, traps with history restores, random
back-pressure everywhere) runs with the scrubber enabled at SCRUB_INTERVAL 0
(acts as 16) while single-bit errors are planted through the VRF backdoor
into random clean lane words every 150 to 400 cycles (a word already
damaged is skipped, so no word gets two errors). Instructions overwrite
some of those words between the scrub read and the write-back, read some
(read-correct queue) and restore some from the history buffer.

Checks: every response, the register dump after every trap and the final
register dump against the model (a stale scrub write-back over a newer
value, or a lost correction, shows as a register difference); at the end,
after one more pass with the unit idle, every stored word of the register
file is the model's data with clean check bits; no uncorrectable report
(SAF_CNT(2) 0: no planted error was turned into a double one); SAF_CNT(1)
is at most one report per planted error plus one per history restore of a
planted slot after its plant (a restore can write back the raw saved word,
which is a new occurrence), and at least one. The number of scrub reads
whose slot an instruction wrote before the write-back is printed."""

import cocotb
import pyuvm

from env.ogv_mix_base import OgvMixBase
from env.ogv_scrub_base import OgvScrubBase
from model import scrub as S
from model import secded


@pyuvm.test()
class TestScrubMix(OgvMixBase, OgvScrubBase):
    async def planter(self, rng):
        bd = self.backdoor()
        while self.planting:
            await self.cycles(rng.randint(150, 400))
            if not self.planting:
                break
            slot = rng.randrange(self.nslot)
            lane = rng.randrange(self.g.nlanes)
            word = bd.peek(slot, lane)
            if word is None or not secded.is_clean(word):
                continue
            await bd.flip(slot, lane, 1 << rng.randrange(72))
            self.planted.append((self.swatch.cycle, slot, lane))

    async def body(self):
        rng = self.cfg.rng("scrubmix")
        self.planted = []
        await self.scrub_config(True, 0)
        self.planting = True
        task = cocotb.start_soon(self.planter(rng))
        await OgvMixBase.body(self)
        await self.drain()
        self.planting = False
        await task
        # one more pass with the unit idle, then every word is clean
        st = await self.scrub_status()
        await self.wait_passes(st["passes"] + 2, 6 * S.pass_bound(self.g, 0), "final passes")
        await self.cycles(32)
        bad = 0
        for s in range(self.nslot):
            for ln in range(self.g.nlanes):
                w = self.stored(s, ln)
                exp = self.model_word(s, ln)
                if w != exp:
                    reg, beat = self.reg_of_slot(s)
                    off = reg * self.g.vreg_bytes
                    if any(b in self.sb.model.vrf_unspec for b in range(off, off + 8)):
                        # unspecified after a machine check: only the code must be clean
                        if w is not None and secded.is_clean(w):
                            continue
                    bad += 1
                    if bad <= 10:
                        self.fail(f"end: slot {s} lane {ln} stored 0x{w or 0:018x}, expected "
                                  f"0x{exp:018x}")
        ce, ue = await self.saf_counts()
        restores = 0
        for c, s, ln in self.planted:
            restores += len([1 for cc, m, rst in self.swatch.writes_of(s, c) if rst and m >> ln & 1])
        self.logger.info(f"planted {len(self.planted)} single-bit errors; SAF_CNT(1) {ce}; "
                         f"restores of planted slots {restores}; SCRUB_CE "
                         f"{(await self.scrub_status())['ce']}")
        self.check(ue == 0, f"SAF_CNT(2) {ue}, expected 0")
        self.check(1 <= ce <= len(self.planted) + restores,
                   f"SAF_CNT(1) {ce}: expected between 1 and {len(self.planted) + restores} "
                   f"(planted {len(self.planted)}, restores {restores})")
        by_slot = {}
        for cw, s, _, rst in self.swatch.writes:
            if not rst:
                by_slot.setdefault(s, set()).add(cw)
        raced = 0
        for c, s in self.swatch.scrub_reads:
            w = by_slot.get(s, ())
            if any(c + k in w for k in range(4)):
                raced += 1
        self.logger.info(f"scrub reads whose slot was written within 3 cycles: {raced}")
        await self.scrub_config(False)
