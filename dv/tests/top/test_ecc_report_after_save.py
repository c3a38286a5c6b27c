"""A damaged lane word that a younger writer saved unread, and that a read
reports only after that save, is reported once: the trap's restore writes
it back, the trapping command completes MCHECK with cause ECC_UE (the
trap's flags and element), and the restore does not report the word again
(programming model, Instruction semantics, exceptions and traps, the
paragraph on restored words: a restored word whose error a read reported
after it was last written is not reported again; Machine checks: every
machine check is reported exactly once; commit chapter, Save and Restore).
The case expects SAF_CNT(2) = 1 and SAF_SYND = ECC_UE alone; the steps,
checks and preconditions are those of the other-reader base
(ogv_ue_other_base).

Main configuration only: the damaged word must be past VL 2 in a written
beat (lane L >= 1); in a one-lane configuration the test cannot run and
fails.
The damaged word is lane word L (random) of beat 0 of v4 at SEW 32. The
trapping command is an older LOAD of v12 whose first beat returns SLVERR
150 cycles late. At VL 2, DIV v4 = v6 / v7 writes beat 0 of v4 but not lane
word L (wholly past VL; the divide unit reads no old value of it), saving
the beat; then at VL = VLMAX MISC MVVV v8 = v4 (flushed; its read reports
the word, after the divide's save). The divide's write precedes the load's
response (a precondition, checked before the response); the test then
tells the model so. The restore writes lane word L back unchanged."""

import pyuvm

from env.ogv_ue_other_base import DST, SPARE, SRC_A, SRC_B, OgvUeOtherBase, OtherCase, mvvv
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestEccReportAfterSave(OgvUeOtherBase):
    rng_name = "uesave"

    def cases(self):
        if not self.check(self.g.nlanes > 1, "the case needs a lane word past VL 2 in a "
                                             "written beat: more than one lane (main "
                                             "configuration); it cannot run here"):
            return []
        vmax32 = self.g.vlen // 32

        def div_then_read(n, h1, h2):
            return [E.setvl(2, 32, 1), E.div(C.DIV, DST, SRC_A, SRC_B, htag=h1),
                    E.setvl(vmax32, 32, 1), mvvv(SPARE, DST)(h2)]
        return [OtherCase("trap LOAD v12; VL 2: DIV v4 = v6 / v7 (lane word L past VL); "
                          "VL max: MISC MVVV v8 = v4", div_then_read, writer="first",
                          early=True, lane_min=1, slow=True, trap_load=True, reporter=None,
                          flusher="old", saved=True)]
