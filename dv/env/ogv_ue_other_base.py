"""Base of the top-level tests of a damaged lane word that one read reports
and a younger whole writer then overwrites, unread, under a saved write
that a restore writes back (programming model, Instruction semantics,
exceptions and traps, the paragraph on restored words: a restored word is
reported only if no read, an instruction's or the scrubber's, reported it
since it was last written; commit chapter, Save and Restore; register file
chapter, Scrubber).

A case (OtherCase) puts the double-bit error into lane word `lane` of beat 0
of v4 (DST), optionally lets the scrubber's walk read it first (the walk
enabled at the shortest interval until its first read of that slot, then
stopped; SAF_CNT(2) must read 1 then), optionally enables FP traps, and
sends its commands, optionally right behind an older LOAD of v12 whose data
return LATE cycles late (an SLVERR on its first beat when it is to trap).
Then CLRTRAP (and SETTRAP 0), the responses against the model (scoreboard),
and, SETTLE cycles after the last one, SAF_CNT(2) = 1, every other SAF_CNT
0 and SAF_SYND = ECC_UE alone; v4, v5 and v8 are loaded clean again and the
register file is compared with the model.

Preconditions (a case whose precondition does not hold has not tested
its case and fails): the model predicts MCHECK with cause ECC_UE for the
case's reporting reader (when it names one); the whole writer wrote beat 0
of v4 before the response of the instruction whose machine check or trap
flushes or restores it (the write was saved before the restore); where a
flushed reader is the reporter, SAF_CNT(2) reads 1 before the older load's
response (its read reported the word before the trap); where the case
says the whole writer's write is saved under an older trap, that write
of beat 0 of v4 came before the trapping load's response, seen EARLY
cycles after the commands: the test then tells the model
(flushed_writes_saved), whose restore then also writes back the old value
that write saved."""

from dataclasses import dataclass
from typing import Callable, Optional

from model import consts as C
from model import encode as E
from model import scrub as S

from .ogv_scrub_base import OgvScrubBase
from .ogv_stim import pack, rand_fp
from .ogv_ue_report_base import OgvUeReportBase

DST, SLOW = 4, 12
SRC_A, SRC_B = 6, 7    # FP32 sources of the writers
SPARE, SPARE2 = 8, 5   # destinations of the readers, loaded clean again after each case
CLEAN_AREA = 0x4000    # the clean loads of v4 and v8 (16 areas of one register)
STORE_AREA = 0x6000    # a STORE reader's data (never written: it machine-checks)
SRC_AREA = 0x3000      # v6, v7
SLOW_AREA = 0x10000    # the older slow load's data, 0x100 per case
LATE = 150             # read latency of the older load (cycles)
EARLY = 100            # cycles after the commands to the early SAF_CNT(2) read
SETTLE = 60            # cycles from the last response to the counter reads
HT_OLD = 0x2000        # host tags: older load, first command, second command
HT_FIRST = 0x1000
HT_SECOND = 0x3000


@dataclass
class OtherCase:
    label: str
    frames: Callable      # frames(case number, htag first, htag second) -> [frame]
    reporter: Optional[str]  # "first" / "second": the reader the model makes MCHECK ECC_UE
    flusher: str          # "first", "second" or "old": whose response flushes or restores
    writer: str           # "first" / "second": the whole writer of v4
    slow: bool = False    # behind an older slow LOAD of v12
    trap_load: bool = False  # that load gets SLVERR (TRAP)
    scrub: bool = False   # the scrubber's walk reads the damaged word first
    traps: int = 0        # FP trap enables during the commands
    early: bool = False   # the reporter is flushed: SAF_CNT(2) = 1 before the old response
    lane_min: int = 0     # the damaged lane is drawn from [lane_min, lanes)
    saved: bool = False   # the writer's write is saved under the older load's trap


def fma_add(vd, a, b):
    return lambda h: E.fma(C.ADD, vd, a, b, htag=h)


def mvvv(vd, src):
    return lambda h: E.misc(C.MVVV, vd, 0, src, htag=h)


def store_dst():
    return lambda h: E.store(DST, STORE_AREA, htag=h)


def pair(first, second):
    """Frames of a case with two commands (first older)."""
    return lambda n, h1, h2: [first(h1), second(h2)]


def one(cmd):
    return lambda n, h1, h2: [cmd(h1)]


class OgvUeOtherBase(OgvUeReportBase, OgvScrubBase):
    def configure(self, cfg):
        cfg.units = cfg.units | {"FMA", "MISC", "DIV", "LOAD"}
        cfg.ls_functs = cfg.ls_functs | {C.LS_UNIT}

    def cases(self):
        """[OtherCase] of the test."""
        raise NotImplementedError

    async def body(self):
        rng = self.cfg.rng(self.rng_name)
        g = self.g
        vmax32 = g.vlen // 32
        normal = {"p_special": 0.0, "p_sub": 0.0}
        self.set_memory(SRC_AREA, pack([rand_fp(C.FP32, rng, **normal)
                                        for _ in range(2 * vmax32)], 32))
        await self.send([E.setvl(vmax32, 32, 1), E.load(SRC_A, SRC_AREA),
                         E.load(SRC_B, SRC_AREA + g.vreg_bytes), E.fence()])
        await self.drain()
        await self.clear_saf()
        self.results = []
        cases = self.cases()
        for n, case in enumerate(cases):
            await self.run_case(n, case, rng.randrange(case.lane_min, g.nlanes), rng)
        await self.check_no_report("after the last case")
        bad = [r for r in self.results if not r[3]]
        self.logger.info(f"{len(cases)} cases, {len(bad)} with a wrong safety-manager count")
        for n, label, ue, _ in bad:
            self.logger.info(f"  case {n}: {label}: SAF_CNT(2) {ue}")

    async def scrub_finds(self, what):
        """The walk (shortest interval) reads slot 0 of v4 once, then stops."""
        slot = self.slot(DST, 0)
        since = self.swatch.cycle
        await self.scrub_config(True, 0)
        t = await self.wait_scrub_read(slot, since, (self.nslot + 2) * S.MIN_INTERVAL
                                       + S.WAIT_LIMIT)
        await self.scrub_config(False)
        await self.cycles(2 * S.MIN_INTERVAL)
        reads = self.swatch.reads_of(slot, since)
        ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        self.check_precondition(t is not None and len(reads) == 1,
                                f"{what}: {len(reads)} walk reads of slot {slot}, expected 1")
        self.check(ue == 1, f"{what}: SAF_CNT(2) {ue} after the walk read the damaged word, "
                            f"expected 1")

    async def run_case(self, n, case, lane, rng):
        g = self.g
        vmax32 = g.vlen // 32
        what = f"case {n} ({case.label}; lane {lane})"
        area = CLEAN_AREA + (n % 16) * g.vreg_bytes
        self.set_memory(area, pack([rand_fp(C.FP32, rng) for _ in range(vmax32)], 32))
        await self.damage(DST, lane, area)
        await self.check_no_report(f"{what}: before the commands")
        self.logger.info(what)
        if case.scrub:
            await self.scrub_finds(what)
        h1, h2, h_old = HT_FIRST + n, HT_SECOND + n, HT_OLD + n
        tags = {"first": h1, "second": h2, "old": h_old}
        await self.send(([E.settrap(case.traps)] if case.traps else [])
                        + [E.setvl(vmax32, 32, 1), E.fence()])
        await self.drain()
        frames = []
        old_area = SLOW_AREA + n * 0x100
        if case.slow:
            self.set_memory(old_area, pack([rand_fp(C.FP32, rng) for _ in range(vmax32)], 32))
            self.env.mem.rd.latency = LATE
            self.env.mem.rd.jitter = 0
            if case.trap_load:
                self.set_read_error(old_area, C.RESP_SLVERR)
            frames.append(E.load(SLOW, old_area, htag=h_old))
        frames += case.frames(n, h1, h2)
        self.watch.clear()
        await self.send(frames)
        exp = {k: self.expected(h) for k, h in tags.items()}
        if case.early or case.saved:
            await self.cycles(EARLY)
        if case.early:
            ue = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
            t_old = self.watch.rsp_cycle(h_old)
            self.check_precondition(ue == 1 and t_old is None,
                                    f"{what}: SAF_CNT(2) {ue} before the older load's "
                                    f"response (at {t_old}), expected 1: the flushed reader "
                                    f"reported the word")
        if case.saved:
            w = self.watch.writes_to({self.slot(DST, 0)})
            t_old = self.watch.rsp_cycle(h_old)
            if self.check_precondition(bool(w) and t_old is None,
                                       f"{what}: the writer of v{DST} ({case.writer} command) "
                                       f"wrote no beat 0 of v{DST} before the older load's "
                                       f"response (at {t_old})"):
                self.sb.flushed_writes_saved([exp[case.writer].seq])
                exp = {k: self.expected(h) for k, h in tags.items()}
        await self.send([E.clrtrap()] + ([E.settrap(0)] if case.traps else []) + [E.fence()])
        await self.drain()
        if case.slow:
            self.env.mem.apply_backpressure()
            if case.trap_load:
                del self.env.mem.rd.err_map[old_area % self.cfg.mem_size]
                del self.sb.mem.rd_err[old_area % self.cfg.mem_size]
        await self.cycles(SETTLE)

        self.logger.info(f"{what}: the model predicts " + ", ".join(
            f"{k} {exp[k]}" for k in tags if exp[k] is not None))
        if case.reporter:
            self.check_precondition(self.is_ue(exp[case.reporter]),
                                    f"{what}: the model predicts {exp[case.reporter]} for the "
                                    f"{case.reporter} command, expected MCHECK ECC_UE")
        t_fl = self.watch.rsp_cycle(tags[case.flusher])
        w = self.watch.writes_to({self.slot(DST, 0)}, hi=t_fl)
        self.check_precondition(t_fl is not None and w,
                                f"{what}: the writer of v{DST} ({case.writer} command) wrote no "
                                f"beat 0 of v{DST} before the {case.flusher} command's "
                                f"response (at {t_fl})")
        ok, cnt, synd = await self.check_one_report(what)
        self.logger.info(f"{what}: SAF_CNT(0..5) {cnt}, SAF_SYND 0x{synd:x}")
        self.results.append((n, case.label, cnt[C.FS_ECC_UE], ok))
        await self.clear_saf(cnt)
        await self.send([E.setvl(vmax32, 32, 1)] + [E.load(r, area) for r in (DST, SPARE, SPARE2)]
                        + [E.fence()])
        await self.drain()
        await self.check_vrf_now(f"{what}: register file")
