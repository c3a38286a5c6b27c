"""Every instruction that machine-checks on the same damaged lane word is a
machine check of its own and is reported, once each (programming model,
Instruction semantics, exceptions and traps, Machine checks: every machine
check is reported to the safety manager exactly once; an uncorrectable
error in a source beat makes the reading instruction MCHECK; registers
chapter, SAF_CNT counts reports).

Lane word L of beat 0 of v4 holds a double-bit error (SAF_INJECT TARGET 2,
SEW 32; L random, 0 in the safety-monitor configuration; SAF_SYND and
SAF_CNT(2) read 0 then); nothing writes v4 afterwards. At VL = VLMAX,
traps disabled, readers of v4 in turn, each followed by CLRTRAP: MISC
MVVV v8 = v4, FMA ADD v8 = v4 + v6, MISC MAX v8 = max(v4, v4), DIV v8 =
v4 / v6, again from the first, 2 x CQ_DEPTH + 1 readers in all (more than
the completion queue has entries, so two of them share an entry).

Expected (model): every reader completes MCHECK with cause ECC_UE. The
first two readers are sent one at a time, each with its CLRTRAP:
SAF_CNT(2) = 1 after the first, 2 after the second (60 cycles after the
response). The others are sent back to back; 60 cycles after the last
response SAF_CNT(2) = the number of readers, every other SAF_CNT 0,
SAF_SYND = ECC_UE alone; v4, v5, v8, v9 loaded clean, the register file
against the model. Precondition: the model predicts MCHECK ECC_UE for
every reader."""

import pyuvm

from env.ogv_ue_count_base import DST, SETTLE, SPARE, SRC_A, OgvUeCountBase
from model import consts as C
from model import encode as E

HT = 0x1000
READERS = (
    ("MISC MVVV v8 = v4", lambda h: E.misc(C.MVVV, SPARE, 0, DST, htag=h)),
    ("FMA ADD v8 = v4 + v6", lambda h: E.fma(C.ADD, SPARE, DST, SRC_A, htag=h)),
    ("MISC MAX v8 = max(v4, v4)", lambda h: E.misc(C.MAX, SPARE, DST, DST, htag=h)),
    ("DIV v8 = v4 / v6", lambda h: E.div(C.DIV, SPARE, SRC_A, DST, htag=h)),
)


@pyuvm.test()
class TestEccReportAgain(OgvUeCountBase):
    rng_name = "ueagain"

    def case_list(self, rng):
        return [rng.randrange(self.g.nlanes)]

    async def run_case(self, n, lane, rng):
        nread = 2 * self.g.cq_depth + 1
        label = f"lane {lane}: {nread} readers of v{DST}, each followed by CLRTRAP"
        what = f"case {n} ({label})"
        area = await self.damage_words(n, [(DST, lane)], rng, what)
        self.logger.info(what)
        await self.prepare()
        tags = [HT + k for k in range(nread)]
        frames = []
        for k, h in enumerate(tags):
            frames += [READERS[k % len(READERS)][1](h), E.clrtrap()]
        for k in range(2):
            await self.send(frames[2 * k:2 * k + 2] + [E.fence()])
            await self.drain()
            await self.cycles(SETTLE)
            ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
            self.check(ue == k + 1, f"{what}: SAF_CNT(2) {ue} after reader {k} "
                                    f"({READERS[k][0]}), expected {k + 1}")
        await self.send(frames[4:])
        await self.close()
        for k, h in enumerate(tags):
            self.expect_ue(what, h, f"reader {k} ({READERS[k % len(READERS)][0]})")
        self.log_reads(what, self.slot(DST, 0), lane)
        await self.check_reports(n, label, nread)
        await self.reload(n, label, area)
