"""A trap's restore writes back a damaged lane word that a read had
reported and that a younger writer saved while overwriting it whole,
unread: the trapping command completes MCHECK with cause ECC_UE (the
trap's flags and element) and the word is not reported again (programming
model, Instruction semantics, exceptions and traps, the paragraph on
restored words: a restored word that holds an uncorrectable error makes the
trapping command MCHECK with cause ECC_UE, and one that a read already
reported is not reported again; commit chapter, Save and Restore; register
file chapter, Scrubber, Reporting). Every case expects SAF_CNT(2) = 1 and
SAF_SYND = ECC_UE alone; the steps, checks and preconditions are those of
the other-reader base (ogv_ue_other_base).

The damaged word is lane word L (random per case) of beat 0 of v4 at
SEW 32, VL = VLMAX. The trapping command is an older LOAD of v12 whose
first beat returns SLVERR 150 cycles late. The writer of v4 writes beat 0
before that response (a precondition, checked before the response); the
test then tells the model so, and the model predicts the load's MCHECK.
Cases:

- MISC MVVV v8 = v4 (flushed by the trap; its read reports the word before
  the load's response), then FMA v4 = v6 + v7 or MISC MVVV v4 = v6;
- FMA v5 = v4 + v7 (flushed; its read reports the word), then FMA
  v4 = v6 + v7;
- the scrubber's walk reads the damaged word (one report), then the
  trapping load and FMA v4 = v6 + v7.

A read that reports the word after the writer's save is in
test_ecc_report_after_save."""

import pyuvm

from env.ogv_ue_other_base import (DST, SPARE, SPARE2, SRC_A, SRC_B, OgvUeOtherBase,
                                   OtherCase, fma_add, mvvv, one, pair)


@pyuvm.test()
class TestEccReportTrapRestore(OgvUeOtherBase):
    rng_name = "uetrap"

    def cases(self):
        fma_w, misc_w = fma_add(DST, SRC_A, SRC_B), mvvv(DST, SRC_A)
        misc_r, fma_r = mvvv(SPARE, DST), fma_add(SPARE2, DST, SRC_B)
        tr = dict(slow=True, trap_load=True, reporter=None, flusher="old", saved=True)
        return [
            OtherCase("trap LOAD v12; MISC MVVV v8 = v4; FMA v4 = v6 + v7",
                      pair(misc_r, fma_w), writer="second", early=True, **tr),
            OtherCase("trap LOAD v12; MISC MVVV v8 = v4; MISC MVVV v4 = v6",
                      pair(misc_r, misc_w), writer="second", early=True, **tr),
            OtherCase("trap LOAD v12; FMA v5 = v4 + v7; FMA v4 = v6 + v7",
                      pair(fma_r, fma_w), writer="second", early=True, **tr),
            OtherCase("the walk reads v4; trap LOAD v12; FMA v4 = v6 + v7",
                      one(fma_w), writer="first", scrub=True, **tr),
        ]
