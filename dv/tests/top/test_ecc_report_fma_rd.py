"""An FMA instruction that reads damaged lane words in several cycles, or
runs several passes over a damaged beat, is one machine check and one
safety-manager report (programming model, Instruction semantics,
exceptions and traps, Machine checks: every machine check is reported
exactly once; register file chapter, Fault reports; registers chapter,
Lane-compare diagnostic: every beat step of a diagnosed instruction runs
two passes, four for FP16).

Cases, each with nothing older in flight and traps disabled (SAF_INJECT
TARGET 2 damages lane word L of beat 0 of a register, loaded at SEW 32; L
random, 0 in the safety-monitor configuration; SAF_SYND and SAF_CNT(2) read
0 before the command):

- two damaged beats: lane word L1 of beat 0 of v4 and lane word L2 of beat
  0 of v5, then at SEW 32, LMUL 2, VL = VLMAX: FMA ADD v8 = v4 + v6 (the
  group v4..v5 read beat by beat);
- lane compare, FP32 and FP16: lane word L of beat 0 of v4 damaged;
  LC_CTRL.ARM, then at VL = VLMAX (SEW 32, or SEW 16 for FP16): FMA ADD
  v8 = v4 + v6, diagnosed (both formats in both configurations).

Expected (model): the FMA completes MCHECK with cause ECC_UE; then CLRTRAP.
60 cycles after the last response SAF_CNT(2) = 1, every other SAF_CNT 0
(no lane-compare report) and SAF_SYND = ECC_UE alone; v4, v5, v8, v9
loaded clean, the register file against the model. Preconditions: the
model predicts MCHECK ECC_UE; with the lane compare, LC_STATUS.BUSY is 0
after the command (the diagnostic took it). The reads of the damaged
beats are logged (VRF read watch)."""

import pyuvm

from env.ogv_ue_count_base import DST, DST2, SPARE, SRC_A, OgvUeCountBase
from model import consts as C
from model import encode as E

HT = 0x1000


@pyuvm.test()
class TestEccReportFmaRd(OgvUeCountBase):
    rng_name = "uefmareads"

    def case_list(self, rng):
        nl = self.g.nlanes
        return [("two beats", (rng.randrange(nl), rng.randrange(nl))),
                ("lane compare", (rng.randrange(nl),), C.FP32),
                ("lane compare", (rng.randrange(nl),), C.FP16)]

    async def run_case(self, n, case, rng):
        kind, lanes = case[:2]
        fmt = case[2] if len(case) > 2 else C.FP32
        g = self.g
        vmax32 = g.vlen // 32
        h = HT + n
        if kind == "two beats":
            l1, l2 = lanes
            label = (f"lane {l1} of v{DST} and lane {l2} of v{DST2} beat 0: LMUL 2: FMA ADD "
                     f"v8 = v4 + v6")
            words = [(DST, l1), (DST2, l2)]
        else:
            l1 = lanes[0]
            label = (f"lane {l1} of v{DST} beat 0: LC_CTRL.ARM; {C.FMT_NAMES[fmt]} FMA ADD "
                     f"v8 = v4 + v6")
            words = [(DST, l1)]
        what = f"case {n} ({label})"
        area = await self.damage_words(n, words, rng, what)
        self.logger.info(what)
        await self.prepare()
        if kind == "two beats":
            await self.send([E.setvl(2 * vmax32, 32, 2),
                             E.fma(C.ADD, SPARE, DST, SRC_A, htag=h)])
        else:
            sew = C.FMT_WIDTH[fmt]
            await self.reg_write(C.REG_LC_CTRL, C.LC_ARM)
            await self.send([E.setvl(g.vlen // sew, sew, 1),
                             E.fma(C.ADD, SPARE, DST, SRC_A, fmt=fmt, htag=h)])
        await self.close()
        self.expect_ue(what, h, "FMA")
        slot = self.slot(DST, 0)
        if kind == "lane compare":
            st = await self.reg_read(C.REG_LC_STATUS)
            self.logger.info(f"{what}: LC_STATUS 0x{st:x}")
            self.check_precondition(not st & C.LC_BUSY, f"{what}: LC_STATUS 0x{st:x}: the "
                                                        f"diagnostic is still armed")
        self.log_reads(what, slot, l1)
        if kind == "two beats":
            self.log_reads(what, self.slot(DST2, 0), lanes[1])
        await self.check_reports(n, label, 1)
        await self.reload(n, label, area)
