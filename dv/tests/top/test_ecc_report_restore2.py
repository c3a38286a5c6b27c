"""A damaged lane word that two trap sequences save and restore, with no
read of it between, is reported by each restore when no read reported it,
and by neither when a read reported it before (programming model,
Instruction semantics, exceptions and traps, the paragraph on restored
words: a restore puts the words back as they were, reported state
included; a restore that finds a damaged word whose error no read reported
reports it, and makes the trapping command MCHECK with cause ECC_UE; a
restored word whose error a read reported is not reported again; Machine
checks: every machine check is reported exactly once; commit chapter, Save
and Restore; register file chapter, Reported-since-written marks).

Each case puts a double-bit error into lane word L of beat 0 of v4
(SAF_INJECT TARGET 2, SEW 32; SAF_SYND and SAF_CNT(2) read 0 then), enables
the NX trap and sends the same trapping writer of v4 twice, each followed
by CLRTRAP and completed before the next one (nothing else in flight):

- FMA ADD v4 = v6 + v10 (3.0 + 0.1: NX on element 0) at VL = VLMAX: it
  writes lane word L (L random, 0 in the safety-monitor configuration);
- main configuration: DIV v4 = v7 / v6 (1.0 / 3.0) at VL 2, L >= 1: lane
  word L is wholly past VL, neither written nor read.

Each writer in two cases: unread (nothing reads the word before the
writers), and read first (at VL = VLMAX, MISC MVVV v8 = v4 and CLRTRAP
before the first writer: the MVVV completes MCHECK ECC_UE and reports the
word, SAF_CNT(2) = 1 then).

Expected (model): each writer completes MCHECK with cause ECC_UE, flags
NX, element 0 (its restore finds the word). Unread: SAF_CNT(2) = 1 after
the first writer (the first restore reports the word) and 2 after the
second (the first restore reported it, no read did: the second restore is
a machine check of its own and reports it again). Read first: SAF_CNT(2) =
1 after the reader and still 1 after each writer (neither restore reports
the word the read reported). The final count 60 cycles after the last
response, with every other SAF_CNT 0 and SAF_SYND = ECC_UE alone; v4, v5,
v8, v9 loaded clean, the register file against the model. Preconditions:
the model's responses as above; each writer wrote beat 0 of v4 before its
trap's ``ctl.flush``; read first: the reader's read returned lane word L
uncorrectable; no instruction read returned the damaged word from the
first writer to the final count (VRF read watch)."""

import pyuvm

from env.ogv_ue_count_base import DST, SETTLE, SPARE, SRC_A, SRC_B, SRC_C, OgvUeCountBase
from model import consts as C
from model import encode as E

HT_FIRST, HT_SECOND, HT_READ = 0x1000, 0x3000, 0x5000


@pyuvm.test()
class TestEccReportRestore2(OgvUeCountBase):
    rng_name = "uerestore2"

    def case_list(self, rng):
        nl = self.g.nlanes
        cases = []
        for read in (False, True):
            cases.append(("FMA", rng.randrange(nl), read))
            if nl > 1:
                cases.append(("DIV", rng.randint(1, nl - 1), read))
        return cases

    def writer(self, kind, htag):
        if kind == "FMA":
            return [E.setvl(self.g.vlen // 32, 32, 1),
                    E.fma(C.ADD, DST, SRC_A, SRC_C, htag=htag)]
        return [E.setvl(2, 32, 1), E.div(C.DIV, DST, SRC_A, SRC_B, htag=htag)]

    async def saf_cnt(self):
        await self.cycles(SETTLE)
        return await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)

    async def run_case(self, n, case, rng):
        kind, lane, read = case
        name = ("VL max: FMA ADD v4 = v6 + v10" if kind == "FMA"
                else "VL 2: DIV v4 = v7 / v6 (lane word past VL)")
        first = "MVVV v8 = v4 first, then " if read else "unread; "
        label = f"lane {lane}: NX enabled; {first}{name}, twice"
        what = f"case {n} ({label})"
        area = await self.damage_words(n, [(DST, lane)], rng, what)
        self.logger.info(what)
        slot = self.slot(DST, 0)
        await self.prepare(traps=C.NX)
        if read:
            h_rd = HT_READ + n
            lo = self.rdw.cycle
            await self.send([E.misc(C.MVVV, SPARE, 0, DST, htag=h_rd), E.clrtrap(), E.fence()])
            await self.drain()
            self.expect_ue(f"{what}, reader", h_rd, "MVVV")
            self.check_precondition(self.rdw.reads_of(slot, lane, lo=lo),
                                    f"{what}: the MVVV's reads did not return lane word {lane} "
                                    f"of v{DST} beat 0 uncorrectable")
            ue = await self.saf_cnt()
            self.check(ue == 1, f"{what}: SAF_CNT(2) {ue} after the reader, expected 1")
        # unread: each restore reports the word; read first: neither does
        want = [1, 1] if read else [1, 2]
        start = self.rdw.cycle
        for k, h in enumerate((HT_FIRST + n, HT_SECOND + n)):
            step = f"{what}, writer {k + 1}"
            lo = self.watch.cycle
            await self.send(self.writer(kind, h))
            await self.send([E.clrtrap(), E.fence()])
            await self.drain()
            self.expect_ue(step, h, kind, flags=C.NX)
            fl = self.first_flush(lo)
            wr = [c for c, s in self.watch.vrf_wr
                  if s == slot and c >= lo and (fl is None or c < fl)]
            self.check_precondition(fl is not None and wr, f"{step}: no write of v{DST} beat 0 "
                                                           f"before the flush (at {fl})")
            if k == 0:
                ue = await self.saf_cnt()
                self.check(ue == want[0], f"{step}: SAF_CNT(2) {ue} after the first restore, "
                                          f"expected {want[0]}")
        await self.send([E.settrap(0), E.fence()])
        await self.drain()
        await self.cycles(SETTLE)
        self.log_reads(what, slot, lane)
        reads = self.rdw.reads_of(slot, lane, lo=start)
        self.check_precondition(not reads, f"{what}: reads returned the damaged word from "
                                           f"the first writer on: {reads}")
        await self.check_reports(n, label, want[1])
        await self.reload(n, label, area)
