"""Environment of the commit unit's history-buffer tests (harness
ogv_commit_tb, shared with the commit suite), written from the commit
chapter (History buffer, Trap sequence, Machine checks).

One clocked loop, driven at the falling edge and sampled in the read-only
phase after driving: it plays issue (queued allocations, held until
accepted), the units (reports scheduled at a cycle), the writeback network
(history pushes scheduled at a cycle, at most one per bank per cycle, each
with its per-lane ``push_rep`` mark and ``push_we`` lane enables, all lanes
unless given, and optionally one push in the ctl.flush cycle; and, the cycle
after each restore write, ``hb.rst_rep``: the VRF's mark of the restored
slot, from ``vrf_rep``, which a test may set, which a push clears on the
lanes of its saving write and on which the restore write then puts back the
marks of the save, ``hb.rst_mark`` on the lanes ``hb.rst_mark_we``, the
other lanes keeping theirs, as the register file chapter says, or from a
responder ``rst_rep_fn`` that a test sets; random bits in the cycles that
follow no restore write of the bank), the watchdog (pulses at a cycle) and
an always-ready response sink. Issue follows the front end's flush rules (a
held uop and every later one become FLUSHED shortcuts until a CLRTRAP; a
CLRTRAP waits for an empty queue). It records every allocation with its tag
and save bit (``hb.save`` of its index in the cycle after the allocation),
the retirement cycle of every OK retirement (the cycle before its
``ctl.commit_valid`` pulse, which the chapter registers), every restore
write (cycle, bank, slot, word; and its ``hb.rst_mark_we`` and
``hb.rst_mark`` lanes and the ``hb.rst_rep`` driven for it), every push with
its lane enables and mark, every ``hb_ue`` report (cycle and fault record),
every response, the flush cycles and the alloc.ready trace. ``exp_save()``
predicts an allocation's save bit from the chapter's save decision alone:
the instruction may trap, or the completion queue holds an entry in the
allocation cycle (one that retires in that cycle counts)."""

import collections
import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cmd"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "common"))

from commit_model import predict_tag  # noqa: E402
from ogv_records import CPL_FIELDS, UOP_FIELDS, check_width, pack, unpack_rsp, width  # noqa
from secded_ref import encode as secded  # noqa: E402

UNIT_NONE, UNIT_FMA, UNIT_DIV, UNIT_MISC, UNIT_LOAD, UNIT_STORE = 0, 1, 2, 3, 4, 5
CLS_CFG, CLS_FMA, CLS_LOAD, CLS_STORE = 0, 1, 4, 5
ST_OK, ST_TRAP, ST_MCHECK, ST_FLUSHED = 0, 1, 2, 3
CLRTRAP = 3
C_FP, C_LOAD_SLVERR, C_ECC_UE, C_RESIDUE, C_WATCHDOG = 2, 6, 10, 11, 12
GEOM = {0: dict(nfma=2, cq=16, hbd=128, nl=4, bpr=2),   # architecture chapter,
        1: dict(nfma=1, cq=4, hbd=32, nl=1, bpr=2)}     # configuration table
NB = 2
TAG_W = 5
# ogv_pkg::fault_info_t packed {src[2:0], pipe[1:0], lane[2:0], block[3:0], sub}
FI_SRC_LSB, FI_LANE_LSB = 10, 5
FSRC_ECC_UE = 2


class HbEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.config = int(os.environ.get("OGV_CONFIG", "0"))
        g = GEOM[self.config]
        self.nfma, self.cq, self.hbd, self.nl, self.bpr = (g[k] for k in
                                                           ("nfma", "cq", "hbd", "nl", "bpr"))
        self.ncpl = self.nfma + 4  # FMA pipes, load, store, divide, misc
        self.ww = self.nl * 72
        self.sw = len(dut.hb_rst_slot) // NB
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.alloc_q = collections.deque()
        self.alloc_cur = None
        self.allocs = []        # dicts: n, tag, uop, save (bit at allocation), cycle
        self.reports = collections.defaultdict(list)   # cycle -> [(port, cpl)]
        self.pushes = collections.defaultdict(list)    # cycle -> [(bank, slot, tag, word)]
        self.pushed = []        # (cycle, bank, slot, tag, word)
        self.push_rep = {}      # (slot, word) -> push_rep lane mask of that push
        self.push_we = {}       # (slot, word) -> push_we lane mask of that push
        self.vrf_rep = {}       # slot -> VRF mark returned after a restore write (0 if absent)
        # (cycle, bank, slot, rst_mark_we, rst_mark, rst_rep) per restore write
        self.rst_marks = []
        # the previous cycle's restore writes: (bank, slot, rst_mark_we, rst_mark, word)
        self._rst_prev = []
        self.push_info = []     # dicts: cycle, bank, slot, rec, tag, word, we, rep
        # restore-write responder: (cycle, bank, slot, word) -> rst_rep lane
        # mask for that write (None: from vrf_rep)
        self.rst_rep_fn = None
        # bits the bench drives where a value is not defined (rst_rep in a
        # cycle that follows no restore write of the bank); a stream of its
        # own, so that the tests' stimulus does not depend on it
        self.junk = random.Random(seed * 7919 + 17)
        self.wdog = set()
        self.flush_push = []    # pushes to make in the next ctl.flush cycle
        self.restores = []      # (cycle, bank, slot, word)
        self.rsps = []          # (cycle, rsp dict)
        self.flushes = []
        self.ready = []         # (cycle, alloc_ready, alloc_valid)
        self.hb_ue = []         # cycles of hb_ue.valid
        self.hb_ue_info = []    # (cycle, src, lane) of each hb_ue report
        self.seq = 0
        self._save_next = []
        self.flushing = False
        self.n_taken = 0        # allocations accepted since reset

    def error(self, msg):
        self.errors.append(msg)
        self.dut._log.error(msg)

    def check(self, cond, msg):
        if not cond:
            self.error(msg)
        return cond

    # ------------------------------------------------------------------ setup
    async def start(self):
        d = self.dut
        check_width(d.alloc_uop, UOP_FIELDS, "alloc_uop")
        assert len(d.cpl_data) == self.ncpl * width(CPL_FIELDS), "cpl_data width"
        assert len(d.hb_rst_word) == NB * self.ww, "hb_rst_word width"
        for s in ("hb_push_we", "hb_push_rep", "hb_rst_rep", "hb_rst_mark_we", "hb_rst_mark"):
            assert len(getattr(d, s)) == NB * self.nl, f"{s} width"
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for s in ("alloc_valid", "alloc_uop", "cpl_valid", "cpl_data", "buserr_valid",
                  "buserr_err", "hb_push_valid", "hb_push_slot", "hb_push_tag",
                  "hb_push_word", "hb_push_we", "hb_push_rep", "hb_rst_rep", "wdog"):
            getattr(d, s).value = 0
        d.m_rsp_tready.value = 1
        d.lsu_wr_idle.value = 1
        d.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_ni.value = 1
        cocotb.start_soon(self._loop())

    # ------------------------------------------------------------ stimulus
    def uop(self, kind, vd=0, lmul=0, trap_en=0, htag=None):
        """A uop of kind fma, load, store, clrtrap or flushed (issue's FLUSHED
        shortcut); lmul is the code (0..3), destination beats LMUL x BPR."""
        u = dict(seq=self.seq & 0xFFFF, host_tag=self.seq if htag is None else htag,
                 sew=2, lmul=lmul, vl=1, trap_en=trap_en, vd=vd, pre_status=ST_OK)
        self.seq += 1
        beats = (1 << lmul) * self.bpr
        if kind == "fma":
            u.update(unit=UNIT_FMA, cls=CLS_FMA, wr_vd=1, dst_beats=beats, src_beats=beats)
        elif kind == "load":
            u.update(unit=UNIT_LOAD, cls=CLS_LOAD, wr_vd=1, dst_beats=beats)
        elif kind == "store":
            u.update(unit=UNIT_STORE, cls=CLS_STORE, src_beats=beats)
        elif kind == "clrtrap":
            u.update(unit=UNIT_NONE, cls=CLS_CFG, funct=CLRTRAP)
        else:
            u.update(unit=UNIT_NONE, cls=CLS_FMA, pre_status=ST_FLUSHED)
        return u

    def alloc(self, u):
        """Queue an allocation; returns its record (tag and save bit filled in
        when it is accepted)."""
        rec = dict(n=len(self.allocs) + len(self.alloc_q), uop=u, tag=None, save=None,
                   cycle=None)
        self.alloc_q.append(rec)
        return rec

    def slots(self, rec):
        u = rec["uop"]
        return [u["vd"] * self.bpr + k for k in range(u["dst_beats"])]

    def report(self, at, rec, trap=0, mcheck=0, cause=0, elem=0, flags=0):
        """A completion report for rec at cycle at, but not before its last
        push (commit chapter: a unit reports no earlier than the cycle after
        its last write's grant, the cycle of that write's push), on a port of
        its unit that is free in that cycle (else the next cycle with one)."""
        at = max(at, rec.get("last_push", 0))
        u = rec["uop"]
        ports = {UNIT_FMA: list(range(self.nfma)), UNIT_LOAD: [self.nfma],
                 UNIT_STORE: [self.nfma + 1]}[u["unit"]]
        while True:
            used = {p for p, *_ in self.reports[at]}
            free = [p for p in ports if p not in used]
            if free:
                break
            at += 1
        self.reports[at].append((free[0], rec, dict(flags=flags, trap=trap, mcheck=mcheck,
                                                    cause=cause, elem=elem, result=0)))

    def codeword(self, bad_lane=None, bad_lanes=()):
        """A raw saved beat: per lane 64 random data bits and their SECDED check
        bits (common cells chapter); bad_lane and every lane in bad_lanes get
        two data bits flipped (an uncorrectable word)."""
        w = 0
        for ln in range(self.nl):
            data = self.rng.getrandbits(64)
            lw = (secded(data) << 64) | data
            if ln == bad_lane or ln in bad_lanes:
                lw ^= 0b11 << self.rng.randrange(62)
            w |= lw << (72 * ln)
        return w

    def push(self, at, rec, slot, word=None, rep=0, we=None):
        """A history push of slot for rec at cycle at (or the next free cycle of
        the slot's bank) with push_rep lane mask rep (the VRF's mark of the word)
        and push_we lane mask we (the saving write's lane enables; every lane
        unless given); returns the word pushed (a valid codeword unless given)."""
        bank = slot % NB
        word = self.codeword() if word is None else word
        we = (1 << self.nl) - 1 if we is None else we
        while any(b == bank for b, *_ in self.pushes[at]):
            at += 1
        self.pushes[at].append((bank, slot, rec, word, rep, we))
        rec["last_push"] = max(rec.get("last_push", 0), at)
        return word

    def _to_flushed(self, rec):
        u = rec["uop"]
        if u["unit"] == UNIT_NONE and u.get("funct") == CLRTRAP:
            return
        u.update(unit=UNIT_NONE, pre_status=ST_FLUSHED, wr_vd=0, dst_beats=0, trap_en=0)
        rec["flushed_by_issue"] = True

    # ------------------------------------------------------------------ loop
    async def _loop(self):
        d = self.dut
        cw = width(CPL_FIELDS)
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            flush_now = int(d.ctl_flush.value) == 1
            # issue, as the command front end feeds it (command front-end
            # chapter, trapped state and flush): at the flush the held uop and
            # every later one until a CLRTRAP become FLUSHED shortcuts, and a
            # CLRTRAP is offered only while the queue is empty
            if flush_now:
                self.flushing = True
                if self.alloc_cur is not None:
                    self._to_flushed(self.alloc_cur)
            if self.alloc_cur is None and self.alloc_q:
                nxt = self.alloc_q[0]
                is_clr = nxt["uop"]["unit"] == UNIT_NONE and nxt["uop"].get("funct") == CLRTRAP
                if not is_clr or not int(d.ctl_cq_busy.value):
                    self.alloc_cur = self.alloc_q.popleft()
                    if is_clr:
                        self.flushing = False
                    elif self.flushing:
                        self._to_flushed(self.alloc_cur)
            if self.alloc_cur is not None and not flush_now:
                # the tag is the bench's own prediction of the tail (commit
                # chapter, Completion queue), compared with alloc.tag below
                self.alloc_cur["uop"]["tag"] = predict_tag(self.n_taken, self.cq)
                d.alloc_uop.value = pack(UOP_FIELDS, self.alloc_cur["uop"])
                d.alloc_valid.value = 1
            else:
                d.alloc_valid.value = 0
            # units
            cv, cd = 0, 0
            for port, rec, cpl in self.reports.pop(c, []):
                if rec["tag"] is None:
                    self.error(f"cycle {c}: report for an entry not allocated yet")
                    continue
                cpl = dict(cpl, tag=rec["tag"])
                rec.setdefault("report_cycle", c)  # the cycle commit sees the report
                cv |= 1 << port
                cd |= pack(CPL_FIELDS, cpl) << (port * cw)
            d.cpl_valid.value = cv
            d.cpl_data.value = cd
            # writeback network: pushes
            pv, ps, pt, pw, pr, pe = 0, 0, 0, 0, 0, 0
            todo = self.pushes.pop(c, [])
            if flush_now and self.flush_push:
                todo += self.flush_push
                self.flush_push = []
            banks = [b for b, *_ in todo]
            if len(set(banks)) != len(banks):
                self.error(f"cycle {c}: bench error: two pushes on one bank")
            for bank, slot, rec, word, *mark in todo:
                rep = mark[0] if mark else 0
                we = mark[1] if len(mark) > 1 else (1 << self.nl) - 1
                if rec["tag"] is None:
                    self.error(f"cycle {c}: push for an entry not allocated yet")
                    continue
                if self.rsp_of(rec)[1] is not None:
                    self.error(f"cycle {c}: bench error: push after its writer's response")
                    continue
                if self.flushes and not flush_now and rec["cycle"] <= self.flushes[-1] and (
                        c > self.flushes[-1]):
                    self.error(f"cycle {c}: bench error: push after the flush "
                               f"(no writer is granted from the flush cycle on)")
                    continue
                pv |= 1 << bank
                ps |= slot << (bank * self.sw)
                pt |= rec["tag"] << (bank * TAG_W)
                pw |= word << (bank * self.ww)
                pr |= rep << (bank * self.nl)
                pe |= we << (bank * self.nl)
                self.pushed.append((c, bank, slot, rec["tag"], word))
                self.push_rep[(slot, word)] = rep
                self.push_we[(slot, word)] = we
                # the saving write cleared the VRF's marks of the lanes it wrote
                self.vrf_rep[slot] = self.vrf_rep.get(slot, 0) & ~we
                self.push_info.append(dict(cycle=c, bank=bank, slot=slot, rec=rec,
                                           tag=rec["tag"], word=word, we=we, rep=rep))
            d.hb_push_valid.value = pv
            d.hb_push_slot.value = ps
            d.hb_push_tag.value = pt
            d.hb_push_word.value = pw
            d.hb_push_rep.value = pr
            d.hb_push_we.value = pe
            # the VRF's marks that the previous cycle's restore writes
            # overwrote, then the marks those writes put back (rst_mark on
            # the lanes rst_mark_we; the other lanes keep theirs)
            rr = 0
            for bank, slot, mwe, mk, word in self._rst_prev:
                mark = self.rst_rep_fn(c - 1, bank, slot, word) if self.rst_rep_fn else None
                mark = self.vrf_rep.get(slot, 0) if mark is None else mark
                rr |= mark << (bank * self.nl)
                self.rst_marks.append((c - 1, bank, slot, mwe, mk, mark))
                self.vrf_rep[slot] = (self.vrf_rep.get(slot, 0) & ~mwe) | (mk & mwe)
            for bank in sorted(set(range(NB)) - {x[0] for x in self._rst_prev}):
                rr |= self.junk.getrandbits(self.nl) << (bank * self.nl)
            self._rst_prev = []
            d.hb_rst_rep.value = rr
            d.wdog.value = int(c in self.wdog)
            await ReadOnly()
            # sample
            rdy = int(d.alloc_ready.value)
            val = int(d.alloc_valid.value)
            self.ready.append((c, rdy, val))
            save = int(d.hb_save.value)
            for rec in self._save_next:  # the bit is written at the allocation edge
                rec["save"] = (save >> (rec["tag"] % self.cq)) & 1
            self._save_next = []
            if val and rdy:
                rec = self.alloc_cur
                rec["tag"] = rec["uop"]["tag"]
                got = int(d.alloc_tag.value)
                self.check(got == rec["tag"], f"cycle {c}: allocation {self.n_taken} (uop "
                                              f"{rec['n']}): alloc.tag 0x{got:02x}, expected "
                                              f"0x{rec['tag']:02x}")
                self.n_taken += 1
                self._save_next.append(rec)
                rec["cycle"] = c
                self.allocs.append(rec)
                self.alloc_cur = None
            if int(d.ctl_commit_valid.value):
                # registered broadcast: the retirement was in the cycle before
                ctag = int(d.ctl_commit_tag.value)
                mine = [r for r in self.allocs if r["tag"] == ctag and "retire" not in r]
                if self.check(mine, f"cycle {c}: commit_valid for tag 0x{ctag:02x}, "
                                    f"no such entry allocated"):
                    mine[0]["retire"] = c - 1
            if int(d.ctl_flush.value):
                self.flushes.append(c)
            rv = int(d.hb_rst_valid.value)
            for b in range(NB):
                if rv >> b & 1:
                    slot = (int(d.hb_rst_slot.value) >> (b * self.sw)) & ((1 << self.sw) - 1)
                    word = (int(d.hb_rst_word.value) >> (b * self.ww)) & ((1 << self.ww) - 1)
                    lm = (1 << self.nl) - 1
                    mwe = (int(d.hb_rst_mark_we.value) >> (b * self.nl)) & lm
                    mk = (int(d.hb_rst_mark.value) >> (b * self.nl)) & lm
                    self.restores.append((c, b, slot, word))
                    self._rst_prev.append((b, slot, mwe, mk, word))
            if int(d.m_rsp_tvalid.value) and int(d.m_rsp_tready.value):
                self.rsps.append((c, unpack_rsp(int(d.m_rsp_tdata.value))))
            if int(d.hb_ue_valid.value):
                self.hb_ue.append(c)
                info = int(d.hb_ue_info.value)
                self.hb_ue_info.append((c, info >> FI_SRC_LSB & 0x7, info >> FI_LANE_LSB & 0x7))

    # ------------------------------------------------------ save decision
    @staticmethod
    def may_trap(u):
        """The chapter's may-trap rule, from the allocated uop alone: an FMA,
        DIV or MISC instruction with a trap enable, a load or a store, or an
        illegal command (pre_status ST_TRAP)."""
        if u.get("pre_status") == ST_TRAP:
            return True
        if u["unit"] in (UNIT_LOAD, UNIT_STORE):
            return True
        return u["unit"] in (UNIT_FMA, UNIT_DIV, UNIT_MISC) and u.get("trap_en", 0) != 0

    def held(self, o, c):
        """True when entry o is in the completion queue in cycle c (allocated
        before c and retiring in c or later), False when it is not, None when
        the bench cannot tell (a retirement without commit_valid whose
        response came after c)."""
        if o["cycle"] is None or o["cycle"] >= c:
            return False
        if "retire" in o:
            return o["retire"] >= c
        rc, _ = self.rsp_of(o)
        if rc is None:
            return True
        return None if rc > c else False

    def exp_save(self, rec):
        """The chapter's save decision for an allocated rec: 1 when it may trap
        or the queue holds an entry in its allocation cycle (an entry retiring
        in that cycle counts), 0 when neither, None when the bench cannot tell.
        Call it once the entries allocated before rec have retired or the
        cycle after rec's allocation has been sampled."""
        if self.may_trap(rec["uop"]):
            return 1
        seen = [self.held(o, rec["cycle"]) for o in self.allocs if o is not rec]
        if any(h is True for h in seen):
            return 1
        return None if any(h is None for h in seen) else 0

    def check_save(self, rec, label):
        """Check rec's save bit against exp_save(); returns the bit the bench
        acts on: 1 only when the prediction and the design both say 1 (the
        writeback network pushes on the design's bit; a push the design did not
        reserve for would stop the simulation on the checker instead of
        failing this check)."""
        exp = self.exp_save(rec)
        rec["exp_save"] = exp
        if exp is None:
            return rec["save"]
        self.check(rec["save"] == exp,
                   f"{label}: uop {rec['n']} allocated in cycle {rec['cycle']}: save "
                   f"{rec['save']}, expected {exp} (may trap {int(self.may_trap(rec['uop']))}, "
                   f"entries held {self.held_count(rec)})")
        return int(exp == 1 and rec["save"] == 1)

    def held_count(self, rec):
        return sum(1 for o in self.allocs if o is not rec and self.held(o, rec["cycle"]))

    # ------------------------------------------------------------ helpers
    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return True
            await RisingEdge(self.dut.clk)
        self.error(f"timed out after {limit} cycles waiting for {what}")
        return False

    async def wait_allocated(self, rec, limit=200):
        """Wait until rec is allocated and its save bit (read in the cycle after
        the allocation) is known."""
        return await self.wait_for(lambda: rec["save"] is not None, limit,
                                   f"allocation of uop {rec['n']}")

    def rsp_of(self, rec):
        for c, r in self.rsps:
            if r["htag"] == rec["uop"]["host_tag"] and r["seq"] == rec["uop"]["seq"]:
                return c, r
        return None, None

    def check_rsp(self, rec, status, cause=None, elem=None, label=""):
        c, r = self.rsp_of(rec)
        if not self.check(r is not None, f"{label}: no response for uop {rec['n']}"):
            return None
        ok = r["status"] == status and (cause is None or r["cause"] == cause) and (
            elem is None or r["elem"] == elem)
        self.check(ok, f"{label}: uop {rec['n']} response status {r['status']} cause "
                       f"{r['cause']} elem {r['elem']}, expected {status} {cause} {elem}")
        return c

    def check_restore(self, pushes, t0, t1, label):
        """The restore writes in cycles [t0, t1] are, per bank, exactly the given
        pushes (cycle, bank, slot, tag, word) in reverse push order."""
        for b in range(NB):
            exp = [(s, w) for _, bank, s, _, w in sorted(pushes, key=lambda p: p[0])
                   if bank == b][::-1]
            got = [(s, w) for c, bank, s, w in self.restores if bank == b and t0 <= c <= t1]
            if got != exp:
                first = next((i for i, (x, y) in enumerate(zip(got, exp)) if x != y),
                             min(len(got), len(exp)))
                self.error(f"{label}: bank {b}: {len(got)} restore writes, expected "
                           f"{len(exp)} (youngest first); first difference at write {first}: "
                           f"got slot {got[first][0] if first < len(got) else None}, expected "
                           f"slot {exp[first][0] if first < len(exp) else None}")

    def check_restore_mcheck(self, own, younger, t0, t1, label):
        """The restore writes in cycles [t0, t1] after a machine check: per bank
        in reverse push order (youngest first), every push of the younger
        instructions (younger) and any of the machine-checked instruction's own
        pushes (own: its destination is unspecified, whichever the buffer
        holds), nothing else. Pushes are (cycle, bank, slot, tag, word)."""
        allp = sorted(own + younger, key=lambda p: p[0])
        ykeys = {(p[2], p[4]) for p in younger}
        for b in range(NB):
            order = [(s, w) for _, bank, s, _, w in allp if bank == b][::-1]
            got = [(s, w) for c, bank, s, w in self.restores if bank == b and t0 <= c <= t1]
            k = 0
            for i, x in enumerate(got):
                while k < len(order) and order[k] != x:
                    k += 1
                if k == len(order):
                    self.error(f"{label}: bank {b}: restore write {i} (slot {x[0]}) is not the "
                               f"next entry of the machine-checked or a younger instruction "
                               f"in youngest-first order")
                    break
                k += 1
            lost = [s for s, w in order if (s, w) in ykeys and (s, w) not in got]
            self.check(not lost, f"{label}: bank {b}: {len(lost)} of "
                                 f"{sum(1 for x in order if x in ykeys)} entries of younger "
                                 f"instructions not restored (first slot "
                                 f"{lost[0] if lost else None})")

    def finish(self, name):
        assert not self.errors, f"{name}: {len(self.errors)} errors; first: {self.errors[0]}"
