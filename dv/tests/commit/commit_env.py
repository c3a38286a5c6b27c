"""Test environment of the commit unit (harness ogv_commit_tb).

One clocked loop plays issue (allocations in program order, FLUSHED
uops after a flush until a CLRTRAP, as the front end does), the execution
units (completion reports after random delays on their ports, none after a
flush), the LSU (write completion after a store commits, lsu_wr_idle,
BUS_ERROR reports) and the response sink (random TREADY). Responses are
compared with CommitModel in order; BUS_ERROR responses are checked to
follow their store's commit.
"""

import collections
import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# The packed-record layouts are shared with the front-end tests.
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cmd"))

from commit_entry import Entry
from commit_model import (CFG_KINDS, CLRTRAP, ST_BUS_ERROR, ST_FLUSHED, ST_OK, ST_TRAP,
                          CommitModel, predict_tag)
from ogv_records import (BUSERR_FIELDS, CPL_FIELDS, UOP_FIELDS, VCFG_FIELDS, check_width,
                         pack, unpack, unpack_rsp, width)

UNIT_NONE, UNIT_FMA, UNIT_LOAD, UNIT_STORE = 0, 1, 4, 5
CLS_CFG, CLS_FMA, CLS_LOAD, CLS_STORE = 0, 1, 4, 5
CAUSE_ILLEGAL, CAUSE_FP, CAUSE_LOAD_PERM, CAUSE_ECC_UE = 1, 2, 3, 10
CAUSE_STORE_SLVERR, CAUSE_STORE_DECERR = 8, 9
NFMA = {0: 2, 1: 1}
CQ_DEPTH = {0: 16, 1: 4}


class CommitEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.config = int(os.environ.get("OGV_CONFIG", "0"))
        self.nfma = NFMA[self.config]
        self.ncpl = self.nfma + 4  # FMA pipes, load, store, divide, misc (last two idle)
        self.rng = random.Random(seed)
        self.model = CommitModel()
        self.errors = []
        self.cycle = 0
        # knobs
        self.n_cmds = 1000
        self.alloc_prob = 0.7
        self.ready_prob = 0.6
        self.trap_rate = 0.03
        self.mcheck_rate = 0.01
        self.illegal_rate = 0.03
        self.buserr_rate = 0.3
        self.max_delay = 30
        # state
        self.flushing = False
        self.pending = []  # [due_cycle, port, entry]
        self.writes = []  # [done_cycle, store entry]
        self.buserr_q = collections.deque()  # (due_cycle, entry, cause)
        self.buserr_cur = None
        self.store_done = {}  # entry idx -> write done cycle
        self.committed_store = set()
        self.bus_expected = []
        self.bus_seen = []
        self.fence_checks = 0
        self.rsp_seen = set()  # entry idx whose response was seen
        self.commit_tags = []
        self.vcfg_seen = []
        self.flushes = 0
        self.done_evts = 0
        self.perf_cmds = 0
        self.rsp_count = 0
        self.n_alloc = 0  # allocations accepted since reset
        self.tag_errors = 0

    async def start(self):
        d = self.dut
        check_width(d.alloc_uop, UOP_FIELDS, "alloc_uop")
        check_width(d.buserr_err, BUSERR_FIELDS, "buserr_err")
        check_width(d.ctl_vcfg, VCFG_FIELDS, "ctl_vcfg")
        assert len(d.cpl_data) == self.ncpl * width(CPL_FIELDS), "cpl_data width"
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for s in ("alloc_valid", "alloc_uop", "cpl_valid", "cpl_data", "buserr_valid",
                  "buserr_err", "m_rsp_tready", "hb_push_valid", "hb_push_slot",
                  "hb_push_tag", "hb_push_word", "hb_push_we", "hb_push_rep", "hb_rst_rep",
                  "wdog"):
            getattr(d, s).value = 0
        d.lsu_wr_idle.value = 1
        d.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_ni.value = 1

    # -- stimulus -----------------------------------------------------------
    def _new_uop(self, idx):
        rng = self.rng
        u = dict(seq=idx & 0xFFFF, host_tag=rng.randrange(1 << 16),
                 suppress=int(rng.random() < 0.25), irq=int(rng.random() < 0.2),
                 vl=rng.randrange(257), sew=rng.randrange(1, 4), lmul=rng.randrange(4),
                 rm=rng.randrange(5), trap_en=rng.randrange(32), pre_status=ST_OK)
        if self.flushing:
            if rng.random() < 0.25:
                self.flushing = False
                u.update(unit=UNIT_NONE, cls=CLS_CFG, funct=CLRTRAP)
                return u, "cfg"
            cls = rng.choice([CLS_CFG, CLS_FMA, CLS_LOAD, CLS_STORE])
            u.update(unit=UNIT_NONE, cls=cls, funct=rng.randrange(7), pre_status=ST_FLUSHED)
            return u, "flushed"
        r = rng.random()
        if r < self.illegal_rate:
            u.update(unit=UNIT_NONE, cls=rng.randrange(16), funct=rng.randrange(64),
                     pre_status=ST_TRAP, pre_cause=CAUSE_ILLEGAL)
            return u, "illegal"
        if r < 0.3:
            fn = rng.choice(CFG_KINDS)
            u.update(unit=UNIT_NONE, cls=CLS_CFG, funct=fn)
            if fn == 0:
                u["pre_result"] = u["vl"]
            return u, "cfg"
        kind = rng.choice(["fma", "fma", "fma", "load", "store", "store"])
        u.update(unit={"fma": UNIT_FMA, "load": UNIT_LOAD, "store": UNIT_STORE}[kind],
                 cls={"fma": CLS_FMA, "load": CLS_LOAD, "store": CLS_STORE}[kind],
                 funct=rng.randrange(3), wr_vd=int(kind != "store"))
        return u, kind

    def _completion(self, e):
        rng = self.rng
        c = dict(tag=e.tag, flags=0, trap=0, mcheck=0, cause=0, elem=0, result=0)
        if e.kind == "fma":
            c["flags"] = rng.choice([0, 0, 0, 1, 2, 3, 16, 8, 4, rng.randrange(32)])
        r = rng.random()
        if r < self.mcheck_rate:
            c.update(mcheck=1, cause=CAUSE_ECC_UE, elem=rng.randrange(1 << 16))
        elif r < self.mcheck_rate + self.trap_rate:
            c.update(trap=1, cause=CAUSE_FP if e.kind == "fma" else CAUSE_LOAD_PERM,
                     elem=rng.randrange(256))
        if rng.random() < 0.2:
            c["result"] = rng.randrange(1 << 64)
        return c

    def _port(self, e):
        if e.kind == "fma":
            return self.rng.randrange(self.nfma)
        return self.nfma if e.kind == "load" else self.nfma + 1

    # -- main loop ----------------------------------------------------------
    async def run(self, max_cycles=200000):
        d = self.dut
        self.max_cycles = max_cycles
        rng = self.rng
        idx = 0
        alloc_cur = None
        while self.cycle < max_cycles:
            await FallingEdge(d.clk)
            self.cycle += 1
            # issue: a new allocation (held until accepted)
            if alloc_cur is None and idx < self.n_cmds and rng.random() < self.alloc_prob:
                u, kind = self._new_uop(idx)
                tag = self._predict_tag()
                u["tag"] = tag
                alloc_cur = Entry(idx, tag, u, None, kind)
                idx += 1
            # as the front end does, a CLRTRAP is offered only while the
            # completion queue is empty (so never during a trap sequence)
            offered = alloc_cur is not None and not (
                self._is_clrtrap(alloc_cur) and int(d.ctl_cq_busy.value))
            if offered:
                d.alloc_uop.value = pack(UOP_FIELDS, alloc_cur.uop)
                d.alloc_valid.value = 1
            else:
                d.alloc_valid.value = 0
            # units: one report per port per cycle
            used = set()
            cvalid, cdata = 0, 0
            for p in sorted(self.pending, key=lambda x: x[0]):
                if p[0] <= self.cycle and p[1] not in used:
                    used.add(p[1])
                    p[2].cpl = self._completion(p[2])
                    cvalid |= 1 << p[1]
                    cdata |= pack(CPL_FIELDS, p[2].cpl) << (p[1] * width(CPL_FIELDS))
                    p[0] = None
            self.pending = [p for p in self.pending if p[0] is not None]
            d.cpl_valid.value = cvalid
            d.cpl_data.value = cdata
            # LSU: write completions, bus errors, idle
            for w in self.writes:
                if w[0] <= self.cycle and w[2] < self.cycle:
                    self.store_done[w[1].idx] = self.cycle
                    if rng.random() < self.buserr_rate:
                        cause = rng.choice([CAUSE_STORE_SLVERR, CAUSE_STORE_DECERR])
                        self.buserr_q.append((w[1], cause))
                    w[0] = None
            self.writes = [w for w in self.writes if w[0] is not None]
            if self.buserr_cur is None and self.buserr_q:
                self.buserr_cur = self.buserr_q.popleft()
            if self.buserr_cur is not None:
                e, cause = self.buserr_cur
                d.buserr_err.value = pack(BUSERR_FIELDS, dict(
                    host_tag=e.uop["host_tag"], seq=e.uop["seq"], cause=cause))
                d.buserr_valid.value = 1
            else:
                d.buserr_valid.value = 0
            busy = any(w[2] <= self.cycle for w in self.writes)
            d.lsu_wr_idle.value = int(not busy and self.buserr_cur is None
                                      and not self.buserr_q)
            d.m_rsp_tready.value = int(rng.random() < self.ready_prob)
            await ReadOnly()
            taken = offered and int(d.alloc_ready.value)
            if taken:
                self._check_tag(alloc_cur)
            self._sample(alloc_cur if taken else None)
            if taken:
                alloc_cur = None
            elif alloc_cur is not None and int(d.ctl_flush.value) \
                    and not self._is_clrtrap(alloc_cur):
                # a uop held at the flush is younger than the trap: FLUSHED
                alloc_cur.uop.update(unit=UNIT_NONE, wr_vd=0, pre_status=ST_FLUSHED)
                alloc_cur.kind = "flushed"
            if idx >= self.n_cmds and alloc_cur is None \
                    and not self.writes and self.buserr_cur is None and not self.buserr_q \
                    and int(d.idle.value) and not int(d.m_rsp_tvalid.value):
                break

    def _predict_tag(self):
        """Tail tag after n_alloc allocations since reset."""
        return predict_tag(self.n_alloc, CQ_DEPTH[self.config])

    def _check_tag(self, e):
        """The offered alloc.tag must be the predicted tail tag."""
        got = int(self.dut.alloc_tag.value)
        if got != e.tag:
            self.tag_errors += 1
            self.errors.append(f"cycle {self.cycle}: allocation {self.n_alloc} (entry {e.idx}): "
                               f"alloc.tag 0x{got:02x}, expected 0x{e.tag:02x}")
        self.n_alloc += 1

    @staticmethod
    def _is_clrtrap(e):
        u = e.uop
        return (u["unit"] == UNIT_NONE and u["cls"] == CLS_CFG and u["funct"] == CLRTRAP
                and u["pre_status"] == ST_OK)

    def _sample(self, alloc_cur):
        d = self.dut
        m = self.model
        if int(d.ctl_flush.value):
            self.flushes += 1
            m.flush_cycles.append(self.cycle)
            self.flushing = True
            # units drop all uncommitted work; the held allocation, if taken
            # now, is flushed by commit
            self.pending = []
        if alloc_cur is not None:
            alloc_cur.alloc_cycle = self.cycle
            m.entries.append(alloc_cur)
            if alloc_cur.uop["unit"] != UNIT_NONE and not int(d.ctl_flush.value):
                self.pending.append([self.cycle + self.rng.randrange(1, self.max_delay),
                                     self._port(alloc_cur), alloc_cur])
        if int(d.ctl_commit_valid.value):
            tag = int(d.ctl_commit_tag.value)
            self.commit_tags.append(tag)
            e = self._entry_of_commit(tag)
            if e is not None and e.kind == "store":
                self.committed_store.add(e.idx)
                # the LSU lowers lsu_wr_idle one to three cycles after the
                # commit pulse (the commit unit's FENCE guard covers three)
                seen = self.cycle + self.rng.randrange(1, 4)
                self.writes.append([seen + self.rng.randrange(0, 16), e, seen])
        if int(d.ctl_vcfg_valid.value):
            self.vcfg_seen.append(tuple(unpack(VCFG_FIELDS, int(d.ctl_vcfg.value)).values()))
        self.done_evts += int(d.done_evt.value)
        self.perf_cmds += int(d.perf_cmd.value)
        if self.buserr_cur is not None and int(d.buserr_ready.value):
            self.bus_expected.append(self.buserr_cur)
            self.buserr_cur = None
        if int(d.m_rsp_tvalid.value) and int(d.m_rsp_tready.value):
            if not int(d.m_rsp_tlast.value):
                self.errors.append(f"cycle {self.cycle}: TLAST low")
            self._check_rsp(unpack_rsp(int(d.m_rsp_tdata.value)))

    def _entry_of_commit(self, tag):
        # A tag (index and wrap bit) names one live entry: the latest one
        # allocated with it. The k-th commit pulse must also be the model's
        # k-th OK commit once the model has reached it (checked in finish()).
        cands = [e for e in self.model.entries if e.tag == tag]
        return cands[-1] if cands else None

    def _check_rsp(self, got):
        self.rsp_count += 1
        if got["status"] == ST_BUS_ERROR:
            self.bus_seen.append(got)
            match = [b for b in self.bus_expected if b[0].uop["host_tag"] == got["htag"]
                     and b[0].uop["seq"] == got["seq"] and b[1] == got["cause"]]
            if not match:
                self.errors.append(f"unexpected BUS_ERROR {got}")
                return
            e = match[0][0]
            self.bus_expected.remove(match[0])
            if not e.uop["suppress"] and e.idx not in self.rsp_seen:
                self.errors.append(f"BUS_ERROR of entry {e.idx} before its store response")
            if any(got[k] for k in ("flags", "elem", "result", "zero")):
                self.errors.append(f"BUS_ERROR with non-zero fields {got}")
            return
        exp = self.model.respond()
        if exp is None:
            self.errors.append(f"cycle {self.cycle}: response {got} when none is due")
            return
        e = self.model.entries[self.model.next - 1]
        self.rsp_seen.add(e.idx)
        if got != exp:
            self.errors.append(f"entry {e.idx} ({e.kind}): got {got}, expected {exp}")
        if e.kind == "cfg" and e.uop["funct"] == 4 and exp["status"] == ST_OK:
            self.fence_checks += 1
            for s in self.model.entries[:e.idx]:
                if s.idx in self.committed_store and s.idx not in self.store_done:
                    self.errors.append(f"FENCE {e.idx} answered before store {s.idx} finished")

    def finish(self, name):
        m = self.model
        log = self.dut._log
        d = self.dut
        if self.cycle >= self.max_cycles:
            self.errors.append(
                f"no end after {self.cycle} cycles: {len(m.entries)} allocated, "
                f"{m.next} answered, alloc_ready {int(d.alloc_ready.value)}, "
                f"idle {int(d.idle.value)}, m_rsp_tvalid {int(d.m_rsp_tvalid.value)}, "
                f"writes {len(self.writes)}, bus errors {len(self.buserr_q)}")
        # the model retires trailing suppressed OK entries only when asked
        while m.respond() is not None:
            self.errors.append("response expected but not seen")
        if m.next != len(m.entries):
            self.errors.append(f"{len(m.entries) - m.next} entries never answered")
        if self.commit_tags != m.ok_tags:
            self.errors.append(f"commit tags differ ({len(self.commit_tags)} vs {len(m.ok_tags)})")
        if self.vcfg_seen != m.vcfgs:
            self.errors.append(f"vcfg pulses differ ({len(self.vcfg_seen)} vs {len(m.vcfgs)})")
        if self.done_evts != m.irqs:
            self.errors.append(f"done events {self.done_evts}, expected {m.irqs}")
        if self.perf_cmds != m.retired:
            self.errors.append(f"perf_cmd pulses {self.perf_cmds}, expected {m.retired}")
        if self.flushes != m.traps_taken:
            self.errors.append(f"{self.flushes} flushes for {m.traps_taken} traps")
        if self.bus_expected:
            self.errors.append(f"{len(self.bus_expected)} BUS_ERROR reports never answered")
        if int(self.dut.trapped.value) != int(m.trapped):
            self.errors.append(f"trapped {int(self.dut.trapped.value)}, expected {m.trapped}")
        kinds = collections.Counter(e.kind for e in m.entries)
        log.info("%s: %d entries %s, %d responses, %d BUS_ERROR, %d traps, %d FENCE checks, "
                 "%d cycles, %d errors", name, len(m.entries), dict(kinds), self.rsp_count,
                 len(self.bus_seen), m.traps_taken, self.fence_checks, self.cycle,
                 len(self.errors))
        for e in self.errors[:10]:
            log.error(e)
        assert not self.errors, f"{len(self.errors)} errors"
