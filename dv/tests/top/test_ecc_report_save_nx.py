"""A damaged lane word that a trapping divide saves unwritten, and that a
younger reader reports after that save, is reported once: the divide's
restore writes it back, the divide completes MCHECK with cause ECC_UE and
its trap's flags and element, and the restore does not report the word
again (programming model, Instruction semantics, exceptions and traps, the
paragraph on restored words: a restored word whose error a read reported
after it was last written is not reported again; Machine checks: every
machine check is reported exactly once; commit chapter, Save and Restore).
The variant of the same case under an older trapping load is
test_ecc_report_after_save.

Main configuration only: the damaged word must be past VL 2 in a written
beat (lane L >= 1); in a one-lane configuration the test cannot run and
fails.

One case per lane L from 1 to NLANES - 1: lane word L of beat 0 of v4
holds a double-bit error (SAF_INJECT TARGET 2, SEW 32; SAF_SYND and
SAF_CNT(2) read 0 then). With the NX trap enabled and nothing older in
flight, back to back: SETVL VL 2; DIV v4 = v7 / v6 (1.0 / 3.0: NX on
element 0; it writes lane word 0 of beat 0 and saves the beat, lane word L
wholly past VL is neither written nor read); SETVL VL = VLMAX; MISC MVVV
v8 = v4. Then CLRTRAP and SETTRAP 0.

Expected (model): the DIV completes MCHECK ECC_UE, flags NX, element 0
(its restore finds the word); the MVVV completes FLUSHED. 60 cycles after
the last response SAF_CNT(2) = 1, every other SAF_CNT 0 and SAF_SYND =
ECC_UE alone; v4, v5, v8, v9 loaded clean, the register file against the
model.

Preconditions (the case is the one named only if they hold): the model's
DIV response as above; the divide wrote beat 0 of v4 before the trap's
``ctl.flush``; a read of that beat (VRF read watch) returned lane word L
uncorrectable after that write and no later than the flush cycle (the
reader's report precedes the restore)."""

import pyuvm

from env.ogv_ue_count_base import DST, SPARE, SRC_A, SRC_B, OgvUeCountBase
from model import consts as C
from model import encode as E

HT_DIV, HT_READ = 0x1000, 0x3000


@pyuvm.test()
class TestEccReportSaveNx(OgvUeCountBase):
    rng_name = "uesavenx"

    def case_list(self, rng):
        if not self.check(self.g.nlanes > 1, "the case needs a lane word past VL 2 in a "
                                             "written beat: more than one lane (main "
                                             "configuration); it cannot run here"):
            return []
        return list(range(1, self.g.nlanes))

    async def run_case(self, n, lane, rng):
        vmax32 = self.g.vlen // 32
        label = f"lane {lane}: NX enabled; VL 2: DIV v4 = v7 / v6; VL max: MISC MVVV v8 = v4"
        what = f"case {n} ({label})"
        area = await self.damage_words(n, [(DST, lane)], rng, what)
        self.logger.info(what)
        h_div, h_rd = HT_DIV + n, HT_READ + n
        await self.prepare(traps=C.NX)
        await self.send([E.setvl(2, 32, 1), E.div(C.DIV, DST, SRC_A, SRC_B, htag=h_div),
                         E.setvl(vmax32, 32, 1), E.misc(C.MVVV, SPARE, 0, DST, htag=h_rd)])
        await self.close(traps=C.NX)

        self.expect_ue(what, h_div, "DIV", flags=C.NX)
        rd = self.prediction(h_rd)
        self.check_precondition(rd is not None and rd.status == C.ST_FLUSHED,
                                f"{what}: the model predicts {rd} for the MVVV, expected "
                                f"FLUSHED")
        slot = self.slot(DST, 0)
        fl = self.first_flush()
        wr = [c for c, s in self.watch.vrf_wr if s == slot and (fl is None or c < fl)]
        self.check_precondition(fl is not None and wr, f"{what}: no write of v{DST} beat 0 "
                                                       f"before the flush (at {fl})")
        reads = self.rdw.reads_of(slot, lane, lo=wr[0] + 1, hi=fl) if wr and fl else []
        self.check_precondition(reads, f"{what}: no read returned lane word {lane} of v{DST} "
                                       f"beat 0 uncorrectable after the divide's write (at "
                                       f"{wr[:1]}) and no later than the flush (at {fl})")
        self.log_reads(what, slot, lane)
        await self.check_reports(n, label, 1)
        await self.reload(n, label, area)
