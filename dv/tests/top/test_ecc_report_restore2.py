"""A damaged lane word that two trap sequences save and restore, with no
read of it between, is reported once: by the first restore, which finds it
unreported; the second restore finds it reported (programming model,
Instruction semantics, exceptions and traps, the paragraph on restored
words: a restored word whose error was already reported is not reported
again, and a restore that finds an uncorrectable word makes the trapping
command MCHECK with cause ECC_UE; commit chapter, Save and Restore;
register file chapter, Reported-since-written marks).

Each case puts a double-bit error into lane word L of beat 0 of v4
(SAF_INJECT TARGET 2, SEW 32; SAF_SYND and SAF_CNT(2) read 0 then), enables
the NX trap and sends the same trapping writer of v4 twice, each followed
by CLRTRAP and completed before the next one (nothing else in flight):

- FMA ADD v4 = v6 + v10 (3.0 + 0.1: NX on element 0) at VL = VLMAX: it
  writes lane word L (L random, 0 in the safety-monitor configuration);
- main configuration: DIV v4 = v7 / v6 (1.0 / 3.0) at VL 2, L >= 1: lane
  word L is wholly past VL, neither written nor read.

Expected (model): each writer completes MCHECK with cause ECC_UE, flags
NX, element 0 (its restore finds the word). After the first: SAF_CNT(2) = 1
(a restore that finds a damaged word that no read reported reports it
once); after the second, 60 cycles after the last response: SAF_CNT(2) = 1
still, every other SAF_CNT 0, SAF_SYND = ECC_UE alone; v4, v5, v8, v9
loaded clean, the register file against the model. Preconditions: the
model's responses as above; each writer wrote beat 0 of v4 before its
trap's ``ctl.flush``; no instruction read returned the damaged word from
the first writer to the second count (VRF read watch)."""

import pyuvm

from env.ogv_ue_count_base import DST, SETTLE, SRC_A, SRC_B, SRC_C, OgvUeCountBase
from model import consts as C
from model import encode as E

HT_FIRST, HT_SECOND = 0x1000, 0x3000


@pyuvm.test()
class TestEccReportRestore2(OgvUeCountBase):
    rng_name = "uerestore2"

    def case_list(self, rng):
        nl = self.g.nlanes
        cases = [("FMA", rng.randrange(nl))]
        if nl > 1:
            cases.append(("DIV", rng.randint(1, nl - 1)))
        return cases

    def writer(self, kind, htag):
        if kind == "FMA":
            return [E.setvl(self.g.vlen // 32, 32, 1),
                    E.fma(C.ADD, DST, SRC_A, SRC_C, htag=htag)]
        return [E.setvl(2, 32, 1), E.div(C.DIV, DST, SRC_A, SRC_B, htag=htag)]

    async def run_case(self, n, case, rng):
        kind, lane = case
        name = ("VL max: FMA ADD v4 = v6 + v10" if kind == "FMA"
                else "VL 2: DIV v4 = v7 / v6 (lane word past VL)")
        label = f"lane {lane}: NX enabled; {name}, twice"
        what = f"case {n} ({label})"
        area = await self.damage_words(n, [(DST, lane)], rng, what)
        self.logger.info(what)
        slot = self.slot(DST, 0)
        await self.prepare(traps=C.NX)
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
                await self.cycles(SETTLE)
                ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
                self.check(ue == 1, f"{step}: SAF_CNT(2) {ue} after the first restore, "
                                    f"expected 1")
        await self.send([E.settrap(0), E.fence()])
        await self.drain()
        await self.cycles(SETTLE)
        self.log_reads(what, slot, lane)
        reads = self.rdw.reads_of(slot, lane, lo=start)
        self.check_precondition(not reads, f"{what}: reads returned the damaged word between "
                                           f"the restores: {reads}")
        await self.check_reports(n, label, 1)
        await self.reload(n, label, area)

