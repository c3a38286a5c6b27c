"""Test environment of the command front end (harness ogv_cmd_tb).

Drives command frames on s_cmd with random gaps, takes uops with random
back-pressure, and compares every uop with the front-end reference model in
program order. Flushes and committed-configuration updates are injected by
the tests through flush() and commit_vcfg(); the model is told of each.
With fof_auto set, the environment plays commit's part for fault-only-first
loads: some cycles after such a load is taken (the uop issue took), and only while the front end
can decode nothing (its output stage empty and the next command one that the
hold keeps back, or no command left), it broadcasts a VL at most the load's
on the fof port; the model takes it at that point of program order.
"""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cmd_consts import (CAUSE_WATCHDOG, CONFIGS, LMUL_CODE, SEW_CODE, ST_MCHECK,
                        UNIT_NONE)
from cmd_model import FrontEndModel
from ogv_records import UOP_FIELDS, VCFG_FIELDS, check_width, pack, unpack


class CmdEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.config = int(os.environ.get("OGV_CONFIG", "0"))
        vlen, nlanes, qdepth = CONFIGS[self.config]
        self.qdepth = qdepth
        self.rng = random.Random(seed)
        self.model = FrontEndModel(vlen, nlanes)
        self.frames = collections.deque()  # frames still to send
        self.sent = []  # every frame sent, in order
        self.received = 0
        self.errors = []
        self.valid_prob = 1.0
        self.ready_prob = 1.0
        self.hold_ready = False
        self.flush_marks = {}  # uop index -> (held, committed)
        self.wdog_marks = set()  # uop indices held at a front-end watchdog expiry
        self.committed = (0, 32, 1, 0, 0)
        self.uop_cycles = []  # cycle of every uop transfer
        self.stats = collections.Counter()  # (class, pre-status) of expected uops
        self.held_kinds = collections.Counter()  # what a flush found held
        self.cycle = 0
        self.fof_auto = False
        self.fof_marks = {}  # uop index -> VL broadcast before its decode
        self.fof_pending = None  # [cycles to wait, VL] of a taken load
        self.fof_cycles = []  # cycle of every VL broadcast
        self.kinds = collections.Counter()  # second-release commands decoded OK

    async def start(self):
        d = self.dut
        check_width(d.uop_data, UOP_FIELDS, "uop_data")
        check_width(d.ctl_vcfg, VCFG_FIELDS, "ctl_vcfg")
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for s in ("s_cmd_tvalid", "s_cmd_tdata", "s_cmd_tlast", "uop_ready", "ctl_flush",
                  "ctl_trapped", "ctl_vcfg_valid", "ctl_vcfg", "ctl_cq_busy",
                  "ctl_commit_valid", "wdog_limit", "fof_valid", "fof_vl"):
            getattr(d, s).value = 0
        d.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_ni.value = 1
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._fof_commit())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def send(self, beats):
        self.frames.append(list(beats))
        self.sent.append(list(beats))

    async def _drive(self):
        d = self.dut
        cur = None  # (beats, index)
        presenting = False
        while True:
            await FallingEdge(d.clk)
            if not presenting:
                if cur is None and self.frames:
                    cur = (self.frames.popleft(), 0)
                if cur is not None and self.rng.random() < self.valid_prob:
                    beats, i = cur
                    d.s_cmd_tdata.value = beats[i]
                    d.s_cmd_tlast.value = int(i == len(beats) - 1)
                    d.s_cmd_tvalid.value = 1
                    presenting = True
                else:
                    d.s_cmd_tvalid.value = 0
            await ReadOnly()
            if presenting and int(d.s_cmd_tready.value):
                beats, i = cur
                cur = (beats, i + 1) if i + 1 < len(beats) else None
                presenting = False
                # tvalid is lowered or replaced at the next falling edge

    async def _monitor(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            ready = (not self.hold_ready) and self.rng.random() < self.ready_prob
            d.uop_ready.value = int(ready)
            await ReadOnly()
            if ready and int(d.uop_valid.value):
                self._check(unpack(UOP_FIELDS, int(d.uop_data.value)))
                self.uop_cycles.append(self.cycle)

    def _front_end_blocked(self):
        """Nothing can be decoded at the next edge: the output stage is empty
        and the next command in program order is held (or there is none)."""
        if int(self.dut.u_dut.out_valid_q.value):
            return False
        nxt = self.received
        return nxt >= len(self.sent) or self.model.vl_dependent(self.sent[nxt][0])

    async def broadcast_fof(self, vl, limit=4000):
        """One fof.valid pulse with VL vl, given at a falling edge while the
        front end is blocked; the model applies it before the next uop. A
        front end that does not block within limit cycles is an error (the
        pulse is then given anyway, so that the run ends)."""
        d = self.dut
        await FallingEdge(d.clk)
        for _ in range(limit):
            if self._front_end_blocked():
                break
            await FallingEdge(d.clk)
        else:
            self.errors.append(f"uop {self.received}: the front end did not stop behind a "
                               f"fault-only-first load within {limit} cycles")
        d.fof_vl.value = vl
        d.fof_valid.value = 1
        self.fof_marks[self.received] = vl
        self.committed = (vl,) + tuple(self.committed[1:])
        self.fof_cycles.append(self.cycle)
        await FallingEdge(d.clk)
        d.fof_valid.value = 0

    async def _fof_commit(self):
        while True:
            await FallingEdge(self.dut.clk)
            if self.fof_pending is None:
                continue
            if self.fof_pending[0] > 0:
                self.fof_pending[0] -= 1
                continue
            vl = self.fof_pending[1]
            self.fof_pending = None
            await self.broadcast_fof(vl)

    def _trimmed_vl(self, vl):
        """The VL commit reports for a fault-only-first load of VL vl: most
        often a trim to 1 .. vl - 1 (a fault at segment i > 0), else vl."""
        if vl > 1 and self.rng.random() < 0.8:
            return self.rng.randrange(1, vl)
        return vl

    def _count_kind(self, exp):
        if exp["pre_status"] != 0 or exp["unit"] == UNIT_NONE:
            return
        if exp["cls"] == 1 and 12 <= exp["funct"] <= 15:
            self.kinds[f"reduction {exp['funct']}" + (" widening" if exp["widen"] else "")] += 1
        elif exp["cls"] == 1 and exp["funct"] == 16:
            self.kinds["FDOT4" + (" scalar" if exp["vscalar"] else "")] += 1
        if exp.get("nf"):
            self.kinds["segmented " + ("load" if exp["wr_vd"] else "store")] += 1
        if exp.get("fof"):
            self.kinds["fault-only-first" + (" segmented" if exp["nf"] else "")] += 1

    def _expect(self, idx):
        if idx in self.fof_marks:
            self.model.fof_commit(self.fof_marks[idx])
        mark = self.flush_marks.get(idx)
        if mark is not None and not mark[0]:
            self.model.set_committed(*mark[1])
            self.model.flush(None)
        exp = self.model.decode(self.sent[idx])
        self.stats[(exp["cls"], exp["pre_status"])] += 1
        self._count_kind(exp)
        if mark is not None and mark[0]:
            self.held_kinds[(exp["cls"], exp["funct"], exp["pre_status"])] += 1
            self.model.set_committed(*mark[1])
            exp = self.model.flush(exp)
        if idx in self.wdog_marks:
            # the command front end chapter: the held uop completes MCHECK
            # WATCHDOG without executing
            exp = dict(exp)
            exp.update(unit=UNIT_NONE, rd_vd=0, rd_vs1=0, rd_vs2=0, wr_vd=0,
                       pre_status=ST_MCHECK, pre_cause=CAUSE_WATCHDOG, pre_result=0)
        return exp

    def _check(self, got):
        idx = self.received
        self.received += 1
        if idx >= len(self.sent):
            self.errors.append(f"uop {idx}: no frame was sent for it")
            return
        cfg = (self.model.vl, self.model.sew, self.model.lmul)
        exp = self._expect(idx)
        bad = {k: (got[k], v) for k, v in exp.items() if got[k] != v}
        if bad:
            frame = " ".join(f"{b:016x}" for b in self.sent[idx])
            self.errors.append(f"uop {idx} frame [{frame}] (model VL, SEW, LMUL before it "
                               f"{cfg}): (got, expected) {bad}")
        # As commit would, answer the fault-only-first load that was issued
        # (also one the model calls illegal: the mismatch is already recorded,
        # and the stream goes on); only the timing comes from the design.
        if self.fof_auto and self.model.holds_decode(got):
            self.fof_pending = [self.rng.randrange(0, 24), self._trimmed_vl(got["vl"])]

    # -- events injected by tests -------------------------------------------
    async def commit_vcfg(self, vl, sew, lmul, rm, trap_en):
        """One ctl.vcfg_valid pulse with a committed configuration."""
        d = self.dut
        await FallingEdge(d.clk)
        d.ctl_vcfg.value = pack(VCFG_FIELDS, dict(vl=vl, sew=SEW_CODE[sew],
                                                  lmul=LMUL_CODE[lmul], rm=rm, trap_en=trap_en))
        d.ctl_vcfg_valid.value = 1
        self.committed = (vl, sew, lmul, rm, trap_en)
        await FallingEdge(d.clk)
        d.ctl_vcfg_valid.value = 0

    async def flush(self, settle=6):
        """Hold issue back, let the front end fill, then pulse ctl.flush."""
        d = self.dut
        self.hold_ready = True
        for _ in range(settle):
            await FallingEdge(d.clk)
        d.ctl_flush.value = 1
        await ReadOnly()
        # Whether a uop is held in the output stage in the flush cycle decides
        # which command the flush rewrites (timing only, not a value check).
        held = bool(int(d.u_dut.out_valid_q.value))
        self.flush_marks[self.received] = (held, self.committed)
        self.fof_pending = None  # a flush ends the hold; no VL is broadcast
        await FallingEdge(d.clk)
        d.ctl_flush.value = 0
        self.hold_ready = False

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.received >= len(self.sent) and not self.frames:
                break
        for _ in range(5):
            await RisingEdge(self.dut.clk)

    def finish(self, name):
        log = self.dut._log
        log.info("%s: %d frames, %d uops, %d mismatches", name, len(self.sent),
                 self.received, len(self.errors))
        log.info("(class, pre-status) counts: %s", dict(sorted(self.stats.items())))
        if self.kinds:
            log.info("second-release commands decoded OK: %s", dict(sorted(self.kinds.items())))
        if self.fof_cycles:
            log.info("fault-only-first VL broadcasts: %d", len(self.fof_cycles))
        if self.held_kinds:
            log.info("held at a flush (class, funct, pre-status): %s",
                     dict(sorted(self.held_kinds.items())))
        for e in self.errors[:10]:
            log.error(e)
        assert not self.errors, f"{len(self.errors)} uop mismatches"
        assert self.received == len(self.sent), \
            f"{self.received} uops for {len(self.sent)} frames"
