"""One instruction that reads a damaged lane word more than once is one
machine check and one safety-manager report (programming model,
Instruction semantics, exceptions and traps, Machine checks: every machine
check is reported exactly once; register file chapter, Fault reports).

Each case puts a double-bit error into lane word L of beat 0 of v4
(SAF_INJECT TARGET 2, SEW 32; L random, 0 in the safety-monitor
configuration; SAF_SYND and SAF_CNT(2) read 0 then) and sends, with nothing
older in flight and traps disabled, one command at SEW 32, VL = VLMAX
unless named:

- MISC MAX v8 = max(v4, v4) (VS1 = VS2 = v4);
- DIV v8 = v4 / v4;
- MISC MAX v4 = max(v4, v6) at VL = 2 x L + 1: lane word L is partly
  active, so the merge read of the kept element and the VS1 read both take
  it;
- MISC CVT FP16 to FP32, v8 = v4 (SETVL SEW 16, VL = VLMAX: 32 in the main
  configuration, 8 in the safety-monitor one; STYPE FP16, DTYPE FP32): one
  source beat serves two destination beats.

Expected (model): the command completes MCHECK with cause ECC_UE; then
CLRTRAP. 60 cycles after the last response SAF_CNT(2) = 1, every other
SAF_CNT 0 and SAF_SYND = ECC_UE alone; v4, v5, v8, v9 loaded clean, the
register file against the model. Precondition: the model predicts MCHECK
ECC_UE. The reads of the damaged beat are logged (VRF read watch)."""

import pyuvm

from env.ogv_ue_count_base import DST, SPARE, SRC_A, OgvUeCountBase
from model import consts as C
from model import encode as E

HT = 0x1000


def max_same(lane, g):
    return "MISC MAX v8 = max(v4, v4)", [], lambda h: E.misc(C.MAX, SPARE, DST, DST, htag=h)


def div_same(lane, g):
    return "DIV v8 = v4 / v4", [], lambda h: E.div(C.DIV, SPARE, DST, DST, htag=h)


def max_merge(lane, g):
    vl = 2 * lane + 1
    return (f"VL {vl}: MISC MAX v4 = max(v4, v6)", [E.setvl(vl, 32, 1)],
            lambda h: E.misc(C.MAX, DST, DST, SRC_A, htag=h))


def cvt_widen(lane, g):
    vl = g.vlen // 16
    return (f"SEW 16, VL {vl}: MISC CVT FP16 to FP32 v8 = v4", [E.setvl(vl, 16, 1)],
            lambda h: E.misc(C.CVT, SPARE, 0, DST, fmt=0, stype=C.T_FP16, dtype=C.T_FP32,
                             htag=h))


COMMANDS = (max_same, div_same, max_merge, cvt_widen)


@pyuvm.test()
class TestEccReportTwice(OgvUeCountBase):
    rng_name = "uetwice"

    def case_list(self, rng):
        nl = self.g.nlanes
        return [(cmd, rng.randrange(nl)) for cmd in COMMANDS]

    async def run_case(self, n, case, rng):
        cmd, lane = case
        name, pre, build = cmd(lane, self.g)
        label = f"lane {lane}: {name}"
        what = f"case {n} ({label})"
        area = await self.damage_words(n, [(DST, lane)], rng, what)
        self.logger.info(what)
        h = HT + n
        await self.prepare()
        await self.send(pre + [build(h)])
        await self.close()
        self.expect_ue(what, h, name)
        self.log_reads(what, self.slot(DST, 0), lane)
        await self.check_reports(n, label, 1)
        await self.reload(n, label, area)
