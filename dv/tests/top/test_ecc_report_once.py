"""One safety-manager report per machine check of a damaged old destination
word (programming model, Instruction semantics, exceptions and traps:
every machine check is reported to the safety manager exactly once, and a
restored word whose error the overwriting instruction already reported is
not reported again; registers chapter, SAF_INJECT, SAF_SYND, SAF_CNT and
Error injection; the unit chapters' tail merges and the commit chapter's
History buffer restore).

Each case arms SAF_INJECT (TARGET 2, double bit) for lane L and loads the
destination v4 clean at SEW 32, VL = VLMAX: the first word that load
writes in lane L (beat 0) holds the uncorrectable error (the model is told
of it). SAF_SYND and SAF_CNT(2) read 0 before the writer. Then SETVL with
a VL that makes that lane word partly active (it holds the last active
element and kept elements) or, where the configuration has more than one
lane, wholly past VL (every element of it at or above VL), and one writer
of v4: FMA ADD, MISC MVVV, MAX, CVT FP64 to FP32, FP16 FMA MACC, DIV,
unit-stride LOAD or strided LOAD. Each writer and position runs in
three situations:

- alone (traps disabled; the SETVL has completed, nothing older is in
  flight);
- with all five FP trap enables (SETTRAP): every writer may trap, so its
  writes are saved in the history buffer;
- right behind an older LOAD of v12 whose read data return ``LATE`` cycles
  late (the older load is still uncommitted when the writer writes, so its
  writes are saved). Precondition: the writer wrote beat 0 of v4 (a LOAD
  writer: issued its read) before the older load's response.

A writer that the model makes MCHECK with cause ECC_UE (its merge read or
a source read found the word, or its trap's restore found it) is that
case's one machine check. A writer that leaves the word unread and
unwritten (the model: OK) is followed by the word's next reader (MISC MVVV
of v4 at VL = VLMAX), which machine-checks on its source read. One more
case (edge-inference configuration): DIV with the NX trap enabled and the
damaged word wholly past VL; the divide unit leaves that word unread, the
trap's restore finds it, and the DIV completes MCHECK with cause ECC_UE
and the trap's flags (precondition: the model predicts that, and the DIV
wrote beat 0 before its response).

Checked in every case: every response against the model (scoreboard);
SAF_CNT(2) = 1 exactly, SAF_SYND = ECC_UE alone and SAF_CNT of every other
source 0, read 60 cycles after the last response; after SAF_SYND and
SAF_CNT(2) are cleared and v4 and v10 are loaded clean again, the register
file against the model, and (at the next case's start) no report since."""

import pyuvm

from env.ogv_stim import pack, rand_fp
from env.ogv_ue_report_base import OgvUeReportBase
from model import consts as C
from model import encode as E

DST, READER, SLOW = 4, 10, 12
SRC_A, SRC_B, SRC_64, SRC_H1, SRC_H2 = 6, 7, 8, 2, 3
SRC_AREA = 0x3000      # v6, v7 (FP32), v8 (FP64), v2, v3 (FP16)
CLEAN_AREA = 0x4000    # the clean loads of v4 and v10 (16 areas of one register)
LOAD_AREA = 0x8000     # a LOAD writer's data, 0x100 per case
SLOW_AREA = 0x10000    # the older slow load's data, 0x100 per case
STRIDE = 12            # the strided LOAD writer (VL x 12 within 0x100)
LATE = 150             # read latency of the older load (cycles)
ALL_TRAPS = C.NV | C.DZ | C.OF | C.UF | C.NX
SETTLE = 60            # cycles from the last response to the counter reads


def _cvt64to32(vd, htag):
    return E.misc(C.CVT, vd, 0, SRC_64, fmt=0, stype=C.T_FP64, dtype=C.T_FP32, htag=htag)


def _load(funct):
    def frame(vd, htag, n):
        a = LOAD_AREA + n * 0x100
        if funct == C.LS_STRIDED:
            return E.load(vd, a, funct=funct, stride=STRIDE, htag=htag)
        return E.load(vd, a, htag=htag)
    return frame


def _plain(build):
    return lambda vd, htag, n: build(vd, htag)


# name, SETVL SEW, destination element width, LOAD writer, frame(vd, htag, case)
WRITERS = [
    ("FMA ADD", 32, 32, False, _plain(lambda vd, h: E.fma(C.ADD, vd, SRC_A, SRC_B, htag=h))),
    ("MISC MVVV", 32, 32, False, _plain(lambda vd, h: E.misc(C.MVVV, vd, 0, SRC_B, htag=h))),
    ("MAX", 32, 32, False, _plain(lambda vd, h: E.misc(C.MAX, vd, SRC_A, SRC_B, htag=h))),
    ("CVT FP64 to FP32", 64, 32, False, _plain(_cvt64to32)),
    ("FP16 FMA MACC", 16, 16, False,
     _plain(lambda vd, h: E.fma(C.MACC, vd, SRC_H1, SRC_H2, fmt=C.FP16, htag=h))),
    ("DIV", 32, 32, False, _plain(lambda vd, h: E.div(C.DIV, vd, SRC_A, SRC_B, htag=h))),
    ("unit-stride LOAD", 32, 32, True, _load(C.LS_UNIT)),
    ("strided LOAD", 32, 32, True, _load(C.LS_STRIDED)),
]
SITUATIONS = ("alone", "FP traps enabled", "behind a slow load")


@pyuvm.test()
class TestEccReportOnce(OgvUeReportBase):
    def configure(self, cfg):
        cfg.units = cfg.units | {"FMA", "DIV", "MISC", "LOAD"}
        cfg.ls_functs = cfg.ls_functs | {C.LS_UNIT, C.LS_STRIDED}

    # ------------------------------------------------------------------ cases
    def case_list(self, rng):
        """(label, writer, VL, lane, situation, trap enables)."""
        nl = self.g.nlanes
        out = []
        for w in WRITERS:
            name, sew, dw, _, _ = w
            per = 64 // dw  # destination elements per lane word
            pos = []
            if nl > 1:
                lane = rng.randint(1, nl - 1)
                pos.append(("partly active", lane * per + rng.randint(1, per - 1), lane))
                pos.append(("wholly past VL", lane * per, lane))
            else:
                pos.append(("partly active", 1, 0))
            for where, vl, lane in pos:
                for situ in SITUATIONS:
                    en = ALL_TRAPS if situ == "FP traps enabled" else 0
                    out.append((f"{name}, lane word {where}, {situ}", w, vl, lane, situ, en))
        if nl > 1:
            div = WRITERS[5]
            lane = rng.randint(1, nl - 1)
            out.append(("DIV, lane word wholly past VL, NX trap: the restore finds the word",
                        div, lane * 2, lane, "restore", C.NX))
        return out

    # ------------------------------------------------------------------ one case
    async def run_case(self, n, case, rng):
        label, (name, sew, dw, is_load, build), vl, lane, situ, en = case
        g = self.g
        vmax32 = g.vlen // 32
        what = f"case {n} ({label}; VL {vl}, lane {lane})"
        area = CLEAN_AREA + (n % 16) * g.vreg_bytes
        self.set_memory(area, pack([rand_fp(C.FP32, rng) for _ in range(vmax32)], 32))
        await self.damage(DST, lane, area)  # the damaged word: beat 0, lane `lane` of v4
        await self.check_no_report(f"{what}: before the writer")
        self.logger.info(f"{what}")

        htag, old_htag, rd_htag = 0x1000 + n, 0x2000 + n, 0x3000 + n
        # the configuration commands complete first: nothing older is in
        # flight when the writer is sent, but the slow load
        await self.send(([E.settrap(en)] if en else []) + [E.setvl_any(vl, sew, 1), E.fence()])
        await self.drain()
        frames = []
        if situ == "behind a slow load":
            self.env.mem.rd.latency = LATE
            self.env.mem.rd.jitter = 0
            frames.append(E.load(SLOW, SLOW_AREA + n * 0x100, sew=sew, htag=old_htag))
        frames.append(build(DST, htag, n))
        self.watch.clear()
        await self.send(frames)
        wexp = self.expected(htag)
        by_writer = self.is_ue(wexp)
        tail = [E.clrtrap()]
        if not by_writer:
            # the writer leaves the damaged word for its next reader
            tail += [E.setvl(vmax32, 32, 1), E.misc(C.MVVV, READER, 0, DST, htag=rd_htag),
                     E.clrtrap()]
        if en:
            tail.append(E.settrap(0))
        await self.send(tail + [E.fence()])
        rexp = None if by_writer else self.expected(rd_htag)
        await self.drain()
        if situ == "behind a slow load":
            self.env.mem.apply_backpressure()
        await self.cycles(SETTLE)

        how = "writer" if by_writer else ("reader" if self.is_ue(rexp) else "none")
        self.check_precondition(how != "none", f"{what}: the model predicts no MCHECK ECC_UE "
                                               f"(writer {wexp}, reader {rexp})")
        self.check_timing(what, situ, is_load, htag, old_htag, n, wexp)
        ok, cnt, synd = await self.check_one_report(what)
        self.logger.info(f"{what}: machine check by the {how}; SAF_CNT(0..5) {cnt}, SAF_SYND "
                         f"0x{synd:x}")
        self.results.append((n, label, how, cnt[C.FS_ECC_UE], ok))
        await self.clear_saf(cnt)
        # v4 (the damaged word or an unspecified destination) and v10 loaded clean
        await self.send([E.setvl(vmax32, 32, 1), E.load(DST, area), E.load(READER, area),
                         E.fence()])
        await self.drain()
        await self.check_vrf_now(f"{what}: register file")

    def check_timing(self, what, situ, is_load, htag, old_htag, n, wexp):
        """The preconditions of the slow-load and restore cases."""
        if situ == "behind a slow load":
            t_old = self.watch.rsp_cycle(old_htag)
            if is_load:
                a = LOAD_AREA + n * 0x100
                seen = [c for c, addr, _ in self.watch.ar
                        if a <= addr < a + 0x100 and t_old is not None and c < t_old]
                self.check_precondition(seen, f"{what}: the LOAD writer issued no read before "
                                              f"the older load's response")
            else:
                w = self.watch.writes_to({self.slot(DST, 0)}, hi=t_old)
                self.check_precondition(t_old is not None and w,
                                        f"{what}: the writer wrote no beat 0 of v{DST} "
                                        f"before the older load's response")
        elif situ == "restore":
            self.check_precondition(self.is_ue(wexp) and wexp.flags & C.NX,
                                    f"{what}: the model predicts {wexp}, expected MCHECK "
                                    f"ECC_UE with the trap's flags (NX)")
            t_rsp = self.watch.rsp_cycle(htag)
            w = self.watch.writes_to({self.slot(DST, 0)}, hi=t_rsp)
            self.check_precondition(t_rsp is not None and w,
                                    f"{what}: no write of v{DST} beat 0 before the response")

    # ------------------------------------------------------------------ body
    async def body(self):
        rng = self.cfg.rng("ueonce")
        g = self.g
        vb = g.vreg_bytes
        vmax32, vmax64, vmax16 = g.vlen // 32, g.vlen // 64, g.vlen // 16
        normal = {"p_special": 0.0, "p_sub": 0.0}
        self.set_memory(SRC_AREA, pack([rand_fp(C.FP32, rng, **normal)
                                        for _ in range(2 * vmax32)], 32))
        self.set_memory(SRC_AREA + 2 * vb, pack([rand_fp(C.FP64, rng, **normal)
                                                 for _ in range(vmax64)], 64))
        self.set_memory(SRC_AREA + 3 * vb, pack([rand_fp(C.FP16, rng, **normal)
                                                 for _ in range(2 * vmax16)], 16))
        await self.send([E.setvl(vmax32, 32, 1), E.load(SRC_A, SRC_AREA),
                         E.load(SRC_B, SRC_AREA + vb), E.setvl(vmax64, 64, 1),
                         E.load(SRC_64, SRC_AREA + 2 * vb, sew=64), E.setvl(vmax16, 16, 1),
                         E.load(SRC_H1, SRC_AREA + 3 * vb, sew=16),
                         E.load(SRC_H2, SRC_AREA + 4 * vb, sew=16), E.fence()])
        await self.drain()
        await self.clear_saf()
        self.results = []
        cases = self.case_list(rng)
        for n, case in enumerate(cases):
            await self.run_case(n, case, rng)
        await self.check_no_report("after the last case")
        bad = [r for r in self.results if not r[4]]
        self.logger.info(f"{len(cases)} cases, {len(bad)} with a wrong safety-manager count")
        for n, label, how, ue, _ in bad:
            self.logger.info(f"  case {n}: {label}: SAF_CNT(2) {ue} (machine check by the "
                             f"{how})")
