"""Base of the top-level tests that count the safety manager's ECC_UE
reports of a damaged VRF lane word that is read more than once: by one
instruction, after a save and before the restore, by several machine-
checked instructions, or restored twice (programming model, Instruction
semantics, exceptions and traps: every machine check is reported to the
safety manager exactly once, and the paragraph on restored words;
register file chapter, Fault reports and Reported-since-written marks;
registers chapter, SAF_INJECT, SAF_SYND and SAF_CNT).

The report base (ogv_ue_report_base) plus the VRF read watch
(ogv_vrf_rd_watch), the model's expected response of every command by host
tag (recorded as the model produces it, so that a response that arrived
before the test looked is still known), the FP32 sources of every case
(v6 = 3.0, v7 = 1.0, v10 = 0.1 in every element, loaded once) and the
steps of a case:

- damage_words(): double-bit errors in lane words of beat 0 of the named
  registers (SAF_INJECT TARGET 2 and a clean load each, the model told);
  SAF_SYND and SAF_CNT(2) read 0 afterwards;
- prepare(): trap enables and SETVL (VL = VLMAX at SEW 32), completed
  before the case's commands; the watches cleared;
- close(): CLRTRAP (and SETTRAP 0), every response against the model
  (scoreboard), then SETTLE cycles;
- check_reports(): SAF_CNT(2) = n exactly, every other SAF_CNT 0 and
  SAF_SYND = ECC_UE alone; then clears them;
- reload(): v4, v5, v8 and v9 loaded clean, the register file against the
  model.

A test gives case_list(rng) and run_case(n, case, rng); a case whose
scenario did not happen (a precondition) fails."""

from model import consts as C
from model import encode as E

from .ogv_stim import pack, rand_fp
from .ogv_ue_report_base import OgvUeReportBase
from .ogv_vrf_rd_watch import OgvVrfRdWatch

DST, DST2 = 4, 5       # the damaged registers (v4, and v5 of an LMUL 2 group)
SPARE = 8              # destination of the readers (v8, v9 of a group of two)
SRC_A, SRC_B, SRC_C = 6, 7, 10   # 3.0, 1.0 and 0.1 in every FP32 element
F32_3, F32_1, F32_01 = 0x40400000, 0x3F800000, 0x3DCCCCCD
SRC_AREA = 0x3000      # v6, v7, v10
CLEAN_AREA = 0x4000    # clean data of the damaged registers (16 areas of one register)
SETTLE = 60            # cycles from the last response to the counter reads


class OgvUeCountBase(OgvUeReportBase):
    rng_name = "uecount"

    def configure(self, cfg):
        cfg.units = cfg.units | {"FMA", "MISC", "DIV", "LOAD"}
        cfg.ls_functs = cfg.ls_functs | {C.LS_UNIT}

    def build_phase(self):
        super().build_phase()
        self.rdw = OgvVrfRdWatch("rdwatch", self, self.dut, self.cfg)

    def case_list(self, rng):
        raise NotImplementedError

    async def run_case(self, n, case, rng):
        raise NotImplementedError

    # ------------------------------------------------------------------ body
    def record_predictions(self):
        """Keep every response the model predicts, by host tag."""
        self.predicted = {}
        model = self.sb.model
        execute = model.execute

        def recorded(frame):
            out = execute(frame)
            if out.rsp is not None:
                self.predicted[out.rsp.htag] = out.rsp
            return out
        model.execute = recorded

    def prediction(self, htag):
        return self.predicted.get(htag)

    async def body(self):
        if self.rdw.missing is not None:
            self.fail(f"cannot run: the VRF read ports fma_rd / sh_rd or ecc_ue of ogv_top "
                      f"are not visible ({self.rdw.missing})")
            return
        self.record_predictions()
        rng = self.cfg.rng(self.rng_name)
        g = self.g
        vmax32 = g.vlen // 32
        vb = g.vreg_bytes
        for k, val in enumerate((F32_3, F32_1, F32_01)):
            self.set_memory(SRC_AREA + k * vb, pack([val] * vmax32, 32))
        await self.send([E.setvl(vmax32, 32, 1), E.load(SRC_A, SRC_AREA),
                         E.load(SRC_B, SRC_AREA + vb), E.load(SRC_C, SRC_AREA + 2 * vb),
                         E.fence()])
        await self.drain()
        await self.clear_saf()
        self.results = []
        cases = self.case_list(rng)
        for n, case in enumerate(cases):
            await self.run_case(n, case, rng)
        await self.check_no_report("after the last case")
        bad = [r for r in self.results if not r[4]]
        self.logger.info(f"{len(cases)} cases, {len(bad)} with a wrong safety-manager count")
        for n, label, got, want, _ in bad:
            self.logger.info(f"  case {n}: {label}: SAF_CNT(2) {got}, expected {want}")

    # ------------------------------------------------------------------ steps
    async def damage_words(self, n, words, rng, what):
        """Double-bit errors in lane word `lane` of beat 0 of each (reg, lane)
        of words; returns the clean area the registers were loaded from."""
        g = self.g
        area = CLEAN_AREA + (n % 16) * g.vreg_bytes
        self.set_memory(area, pack([rand_fp(C.FP32, rng) for _ in range(g.vlen // 32)], 32))
        for reg, lane in words:
            await self.damage(reg, lane, area)
        await self.check_no_report(f"{what}: before the commands")
        return area

    async def prepare(self, traps=0):
        """Trap enables and VL = VLMAX at SEW 32, completed; watches cleared."""
        await self.send(([E.settrap(traps)] if traps else [])
                        + [E.setvl(self.g.vlen // 32, 32, 1), E.fence()])
        await self.drain()
        self.watch.clear()
        self.rdw.clear()

    async def close(self, traps=0):
        """CLRTRAP (SETTRAP 0 when traps were enabled), responses drained,
        SETTLE cycles."""
        await self.send([E.clrtrap()] + ([E.settrap(0)] if traps else []) + [E.fence()])
        await self.drain()
        await self.cycles(SETTLE)

    def first_flush(self, lo=0):
        """First cycle at or after lo with ``ctl.flush`` high, or None."""
        return next((c for c in self.watch.flushes if c >= lo), None)

    def log_reads(self, what, slot, lane):
        reads = self.rdw.reads_of(slot)
        self.logger.info(f"{what}: reads of slot {slot} (cycle, port, ue) "
                         f"{[(c, p, u) for c, p, _, u in reads]}; lane {lane} uncorrectable in "
                         f"{len(self.rdw.reads_of(slot, lane))}; ECC_UE report cycles "
                         f"{self.rdw.ue_reports}")

    def expect_ue(self, what, htag, name, flags=None):
        """Precondition: the model predicts MCHECK with cause ECC_UE for htag
        (with the flags given, when given; element 0)."""
        rsp = self.prediction(htag)
        ok = self.is_ue(rsp) and (flags is None or (rsp.flags == flags and rsp.elem == 0))
        want = "MCHECK ECC_UE" + ("" if flags is None else f", flags 0x{flags:02x}, element 0")
        return self.check_precondition(ok, f"{what}: the model predicts {rsp} for the {name}, "
                                           f"expected {want}")

    async def check_reports(self, n, label, want):
        """SAF_CNT(2) = want, every other SAF_CNT 0, SAF_SYND = ECC_UE alone
        (SAF_SYND 0 when want is 0); the counters and SAF_SYND cleared."""
        what = f"case {n} ({label})"
        cnt = await self.report_counts()
        synd = await self.reg_read(C.REG_SAF_SYND)
        others = [c for s, c in enumerate(cnt) if s != C.FS_ECC_UE]
        want_synd = 1 << C.FS_ECC_UE if want else 0
        ok = self.check(cnt[C.FS_ECC_UE] == want, f"{what}: SAF_CNT(2) {cnt[C.FS_ECC_UE]}, "
                                                  f"expected {want}")
        ok &= self.check(others == [0] * 5, f"{what}: SAF_CNT(0..5) {cnt}, expected no source "
                                            f"but ECC_UE")
        ok &= self.check(synd == want_synd, f"{what}: SAF_SYND 0x{synd:x}, expected "
                                            f"0x{want_synd:x}")
        self.logger.info(f"{what}: SAF_CNT(0..5) {cnt}, SAF_SYND 0x{synd:x}")
        self.results.append((n, label, cnt[C.FS_ECC_UE], want, ok))
        await self.clear_saf(cnt)
        return ok

    async def reload(self, n, label, area):
        """v4, v5, v8 and v9 loaded clean; the register file against the model."""
        await self.send([E.setvl(self.g.vlen // 32, 32, 1)]
                        + [E.load(r, area) for r in (DST, DST2, SPARE, SPARE + 1)]
                        + [E.fence()])
        await self.drain()
        await self.check_vrf_now(f"case {n} ({label}): register file")
