"""Scoreboard: runs the reference model on every command frame in program order
and compares every response with the model's, in order. BUS_ERROR responses
are asynchronous and are matched apart (each must follow its store's own
response). After the test the memory image is compared with the model's,
except bytes the specification leaves unspecified."""

import os
import sys
from collections import deque
from pathlib import Path

from pyuvm import uvm_component, uvm_subscriber

from model import consts as C
from model.encode import Rsp
from model.memory import MemImage
from model.model import OgvModel

MAX_REPORTED = 20


class OgvScoreboard(uvm_component):
    def __init__(self, name, parent, cfg):
        super().__init__(name, parent)
        self.cfg = cfg

    def build_phase(self):
        g = self.cfg.geom
        self.mem = MemImage(self.cfg.mem_size, g.beat_bytes)
        self.model = OgvModel(g, self.mem, units=self.cfg.units,
                              ls_functs=self.cfg.ls_functs)
        self.cmd_export = uvm_subscriber.uvm_AnalysisImp("cmd_export", self, self.write_cmd)
        self.rsp_export = uvm_subscriber.uvm_AnalysisImp("rsp_export", self, self.write_rsp)
        self.expected = deque()      # (Rsp, note) in program order
        self.expected_async = []     # BUS_ERROR Rsp
        self.pending_seq = set()     # sequence numbers of in-order responses not yet seen
        self.errors = []
        self.logged = {}
        self.matched = 0
        self.matched_async = 0
        self.fma_elems = 0
        self.log_all = False
        # test plan cover points, counted only in the coverage mode of the top suite
        self.cover = None
        if os.environ.get("OGV_COVER_FILE"):
            sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "coverage"))
            from ogv_cover_points import CoverPoints
            self.cover = CoverPoints(g, os.environ["OGV_COVER_FILE"])

    # --------------------------------------------------------------- errors
    def error(self, msg, kind="response"):
        """Record an error; the first MAX_REPORTED of each kind are logged."""
        self.errors.append(msg)
        self.logged[kind] = self.logged.get(kind, 0) + 1
        if self.logged[kind] <= MAX_REPORTED:
            self.logger.error(msg)

    # --------------------------------------------------------------- inputs
    def write_cmd(self, item):
        pre = self.cover.before(self.model) if self.cover else None
        out = self.model.execute(item.frame)
        if self.cover:
            self.cover.command(self.model, pre, item.frame, out)
        self.fma_elems += out.fma_elems
        note = f"{out.kind} {item}"
        if out.rsp is not None:
            self.expected.append((out.rsp, note))
            self.pending_seq.add(out.rsp.seq)
        for be in out.bus_errors:
            self.expected_async.append(be)
        if self.log_all:
            self.logger.info(f"cmd {note} -> {out.rsp}")

    def write_rsp(self, rsp):
        if rsp.status == C.ST_BUS_ERROR:
            if self.cover:
                self.cover.bus_error(rsp)
            if rsp in self.expected_async:
                if rsp.seq in self.pending_seq:
                    self.error(f"BUS_ERROR {rsp} arrived before its store's own response")
                self.expected_async.remove(rsp)
                self.matched_async += 1
            else:
                self.error(f"unexpected BUS_ERROR response {rsp}; expected one of "
                           f"{[str(r) for r in self.expected_async]}")
            return
        if not self.expected:
            self.error(f"unexpected response {rsp}")
            return
        exp, note = self.expected.popleft()
        self.pending_seq.discard(exp.seq)
        if rsp != exp:
            self.error(f"response mismatch for {note}:\n  expected {exp}\n  got      {rsp}")
        else:
            self.matched += 1

    # --------------------------------------------------------------- control
    def machine_check(self, seq, cause):
        """A machine check whose timing the instruction-level model cannot know
        (watchdog, AXI timeout) hits the youngest command sent, sequence number
        seq: the model undoes it and its expected response becomes MCHECK with
        that cause (flags and element 0); the model traps, and the command's
        destination is unspecified (OgvModel.machine_check_last)."""
        if (self.model.seq - 1) & 0xFFFF != seq:
            raise ValueError(f"machine_check: seq {seq} is not the youngest command")
        note = f"seq {seq}"
        if self.expected and self.expected[-1][0].seq == seq:
            _, note = self.expected.pop()
        exp = self.model.machine_check_last(cause)
        self.expected.append((exp, f"machine check {note}"))
        self.pending_seq.add(seq)

    def flushed_writes_saved(self, seqs):
        """The younger commands with sequence numbers seqs, flushed behind the
        last TRAP, wrote their destination beats before the flush (the test
        has seen it): the trap's restore writes back the old values they
        saved, and the trapping command's expected response (not yet
        matched) becomes what OgvModel.flushed_writes_saved gives. Returns it."""
        exp = self.model.flushed_writes_saved(seqs)
        for k, (rsp, note) in enumerate(self.expected):
            if rsp.seq == exp.seq and rsp.htag == exp.htag:
                if rsp != exp:
                    self.expected[k] = (exp, f"{note}, restore of saved younger writes")
                return exp
        raise ValueError(f"flushed_writes_saved: the response of seq {exp.seq} was matched "
                         f"already")

    def outstanding(self):
        return len(self.expected) + len(self.expected_async)

    def flush(self):
        """Reset of the DUT: forget every expectation and reset the model state."""
        if self.cover:
            self.cover.reset(self.outstanding())
        self.expected.clear()
        self.expected_async.clear()
        self.pending_seq.clear()
        self.model.reset()

    def set_memory(self, addr, payload, dut_mem):
        """Initial memory contents, written to both the DUT memory and the model."""
        self.mem.write(addr, payload)
        if addr + len(payload) <= len(dut_mem):
            dut_mem[addr:addr + len(payload)] = payload
        else:
            for k, b in enumerate(payload):
                dut_mem[(addr + k) % len(dut_mem)] = b

    def compare_memory(self, dut_mem):
        model = self.mem.data
        if bytes(dut_mem) == bytes(model):
            return 0
        diffs = [a for a in range(len(model)) if dut_mem[a] != model[a]
                 and a not in self.mem.unspecified]
        for a in diffs[:MAX_REPORTED]:
            seq = self.mem.writer.get(a)
            src = f" (last stored by seq {seq})" if seq is not None else " (initial contents)"
            off = a - self.cfg.dump_base
            if 0 <= off < 32 * self.cfg.geom.vreg_bytes:  # end-of-test VRF dump
                vb = self.cfg.geom.vreg_bytes
                src = f" (VRF dump: v{off // vb} byte {off % vb})"
            self.error(f"memory mismatch at 0x{a:05x}: expected 0x{model[a]:02x} "
                       f"got 0x{dut_mem[a]:02x}{src}", kind="memory")
        if len(diffs) > MAX_REPORTED:
            self.error(f"... {len(diffs)} mismatching bytes in all", kind="memory summary")
            by_seq = {}
            for a in diffs:
                seq = self.mem.writer.get(a)
                by_seq[seq] = by_seq.get(seq, 0) + 1
            self.logger.error("mismatching bytes per storing command: " + ", ".join(
                f"{'initial' if q is None else f'seq {q}'}: {n}"
                for q, n in sorted(by_seq.items(), key=lambda kv: -1 if kv[0] is None else kv[0])))
        vb = self.cfg.geom.vreg_bytes
        by_reg = {}
        for a in diffs:
            off = a - self.cfg.dump_base
            if 0 <= off < 32 * vb:
                by_reg[off // vb] = by_reg.get(off // vb, 0) + 1
        if by_reg:
            self.logger.error("VRF dump: mismatching bytes per register: " + ", ".join(
                f"v{r}: {n}" for r, n in sorted(by_reg.items())))
        return len(diffs)

    def check_phase(self):
        if self.cover:
            self.cover.write()
        for seq, what in self.model.unspec_reads[:MAX_REPORTED]:
            self.error(f"test defect: seq {seq} ({what}) reads register bytes the model "
                       f"holds unspecified (after a machine check); its results cannot be "
                       f"checked", kind="unspecified")
        for exp, note in list(self.expected)[:MAX_REPORTED]:
            self.error(f"missing response: expected {exp} for {note}", kind="missing")
        for exp in self.expected_async[:MAX_REPORTED]:
            self.error(f"missing BUS_ERROR response {exp}", kind="missing")
