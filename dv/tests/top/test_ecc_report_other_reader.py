"""A damaged lane word reported by one reader, then overwritten without a
read by a younger whole writer whose write is saved, is not reported again
when the restore writes it back (programming model, Instruction semantics,
exceptions and traps, the paragraph on restored words; commit chapter, Save
and Restore; register file chapter, Scrubber, Reporting). Every case
expects SAF_CNT(2) = 1 and SAF_SYND = ECC_UE alone; the steps, checks and
preconditions are those of the other-reader base (ogv_ue_other_base).

The damaged word is lane word L (random per case) of beat 0 of v4 at
SEW 32, VL = VLMAX. Cases (the reader older than the writer; "behind a
slow load": both right behind an older LOAD of v12 whose data return 150
cycles late, so the writer's writes are saved):

- STORE of v4 (its data read machine-checks), then FMA v4 = v6 + v7 or
  MISC MVVV v4 = v6, behind a slow load;
- MISC MVVV v8 = v4 (machine-checked), then FMA v4 = v6 + v7 or MISC
  MVVV v4 = v6, behind a slow load (without the older load the writer need
  not have written v4 before the machine check);
- FMA v5 = v4 + v7 (machine-checked), then FMA v4 = v6 + v7, alone and
  behind a slow load;
- the scrubber's walk reads the damaged word (one report), then FMA
  v4 = v6 + v7 with the NX trap enabled: it traps, its restore writes the
  damaged word back, and it completes MCHECK with cause ECC_UE and the
  trap's flags (the model predicts it), with no second report."""

import pyuvm

from env.ogv_ue_other_base import (DST, SPARE, SPARE2, SRC_A, SRC_B, OgvUeOtherBase,
                                   OtherCase, fma_add, mvvv, one, pair, store_dst)
from model import consts as C


@pyuvm.test()
class TestEccReportOtherReader(OgvUeOtherBase):
    rng_name = "ueother"

    def cases(self):
        fma_w, misc_w = fma_add(DST, SRC_A, SRC_B), mvvv(DST, SRC_A)
        misc_r, fma_r = mvvv(SPARE, DST), fma_add(SPARE2, DST, SRC_B)
        rd = dict(reporter="first", flusher="first", writer="second")
        return [
            OtherCase("STORE v4, then FMA v4 = v6 + v7, behind a slow load",
                      pair(store_dst(), fma_w), slow=True, **rd),
            OtherCase("STORE v4, then MISC MVVV v4 = v6, behind a slow load",
                      pair(store_dst(), misc_w), slow=True, **rd),
            OtherCase("MISC MVVV v8 = v4, then FMA v4 = v6 + v7, behind a slow load",
                      pair(misc_r, fma_w), slow=True, **rd),
            OtherCase("MISC MVVV v8 = v4, then MISC MVVV v4 = v6, behind a slow load",
                      pair(misc_r, misc_w), slow=True, **rd),
            OtherCase("FMA v5 = v4 + v7, then FMA v4 = v6 + v7, alone",
                      pair(fma_r, fma_w), **rd),
            OtherCase("FMA v5 = v4 + v7, then FMA v4 = v6 + v7, behind a slow load",
                      pair(fma_r, fma_w), slow=True, **rd),
            OtherCase("the walk reads v4, then FMA v4 = v6 + v7 with NX enabled traps",
                      one(fma_w), reporter="first", flusher="first", writer="first",
                      scrub=True, traps=C.NX),
        ]
