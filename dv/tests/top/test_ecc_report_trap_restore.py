"""A trap's restore writes back a damaged lane word that a read had
reported and that a younger writer saved without reading it (overwritten
whole, or left unwritten in a written beat): the trapping command completes as the model predicts and the
word is not reported again (programming model, Instruction semantics,
exceptions and traps, the paragraph on restored words: a restored word
that holds an uncorrectable error makes the trapping command MCHECK with
cause ECC_UE, and one that a read already reported is not reported again;
commit chapter, Save and Restore; register file chapter, Scrubber,
Reporting). Every case expects SAF_CNT(2) = 1 and SAF_SYND = ECC_UE alone;
the steps, checks and preconditions are those of the other-reader base
(ogv_ue_other_base).

The damaged word is lane word L (random per case) of beat 0 of v4 at
SEW 32, VL = VLMAX. The trapping command is an older LOAD of v12 whose
first beat returns SLVERR 150 cycles late (TRAP, element 0). Cases:

- MISC MVVV v8 = v4 (flushed by the trap; its read reports the word before
  the load's response), then FMA v4 = v6 + v7 or MISC MVVV v4 = v6;
- FMA v5 = v4 + v7 (flushed; its read reports the word), then FMA
  v4 = v6 + v7;
- the scrubber's walk reads the damaged word (one report), then the
  trapping load and FMA v4 = v6 + v7;
- where the configuration has more than one lane (L >= 1): at VL = 2,
  DIV v4 = v6 / v7 writes beat 0 of v4 but not lane word L (wholly past
  VL; the divide unit reads no old value of it), then at VL = VLMAX MISC
  MVVV v8 = v4 (flushed; its read reports the word, after the divide's
  saved write); the restore writes lane word L back unchanged."""

import pyuvm

from env.ogv_ue_other_base import (DST, SPARE, SPARE2, SRC_A, SRC_B, OgvUeOtherBase,
                                   OtherCase, fma_add, mvvv, one, pair)
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestEccReportTrapRestore(OgvUeOtherBase):
    rng_name = "uetrap"

    def cases(self):
        fma_w, misc_w = fma_add(DST, SRC_A, SRC_B), mvvv(DST, SRC_A)
        misc_r, fma_r = mvvv(SPARE, DST), fma_add(SPARE2, DST, SRC_B)
        tr = dict(slow=True, trap_load=True, reporter=None, flusher="old")
        out = [
            OtherCase("trap LOAD v12; MISC MVVV v8 = v4; FMA v4 = v6 + v7",
                      pair(misc_r, fma_w), writer="second", early=True, **tr),
            OtherCase("trap LOAD v12; MISC MVVV v8 = v4; MISC MVVV v4 = v6",
                      pair(misc_r, misc_w), writer="second", early=True, **tr),
            OtherCase("trap LOAD v12; FMA v5 = v4 + v7; FMA v4 = v6 + v7",
                      pair(fma_r, fma_w), writer="second", early=True, **tr),
            OtherCase("the walk reads v4; trap LOAD v12; FMA v4 = v6 + v7",
                      one(fma_w), writer="first", scrub=True, **tr),
        ]
        if self.g.nlanes > 1:
            vmax32 = self.g.vlen // 32

            def div_then_read(n, h1, h2):
                return [E.setvl(2, 32, 1), E.div(C.DIV, DST, SRC_A, SRC_B, htag=h1),
                        E.setvl(vmax32, 32, 1), mvvv(SPARE, DST)(h2)]
            out.append(OtherCase("trap LOAD v12; VL 2: DIV v4 = v6 / v7 (lane word L past VL); "
                                 "VL max: MISC MVVV v8 = v4", div_then_read, writer="first",
                                 early=True, lane_min=1, **tr))
        return out
