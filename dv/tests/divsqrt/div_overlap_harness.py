"""Harness of the lane bench's overlap tests: the DivHarness driver, monitor
and scoreboard, with the chapter's stage model (div_stage_model) checked
every cycle, and streams driven by per-cycle policies.

Each cycle the model's in_ready (when an operation is presented), out_valid
and iter_o must equal the lane's; the model advances with the lane's own
acceptance, so the run goes on after a difference (every differing cycle
is counted, the first three per output reported). Residue checks: an
injection pulse on res_inj_i[h] arms half h, and the model's next check of
an iterated element of half h consumes it; the lane must pulse res_err_o[h]
exactly in the cycle the model predicts, with the operation's tag on
res_err_tag_o, and nowhere else. An injection pulse in a check cycle of
that half is consumed by that check (the chapter's rule; this includes the
cycle after a flush that found an iterated operation in the round stage),
so injections may be made in any cycle, flush cycles included.

Phases: when a flush is raised the occupied stages are recorded (A prepare,
I iterate, T remain, R round, O1 output in its check cycle, Oh output held
by out_ready_i low), likewise where an injection is made, so a test can show
that its flushes and injections met every phase."""

import collections

import div_config as cfg
from div_harness import DivHarness
from div_stage_model import StageModel, iterating_halves


class OverlapHarness(DivHarness):
    def __init__(self, dut, ready_seed=cfg.SEEDS["ready"], p_ready=1.0):
        super().__init__(dut, ready_seed=ready_seed, p_ready=p_ready)
        self.model = StageModel()
        self.armed = [0, 0]
        self.expected_pulses = {}  # cycle -> {half: tag}
        self.flush_phases = collections.Counter()
        self.inject_phases = collections.Counter()
        self.accept_cycles = {}  # id(op) -> cycle
        self.mismatches = collections.Counter()  # per output: cycles differing
        self.tag_ops = {}  # tag -> the last operation accepted with it
        self.late_checks = []  # operations a flush found in R: checked in the next cycle
        self.inject_log = []  # (cycle, mask) of every injection made

    def phases(self):
        st = self.model.st
        out = set()
        for s in ("A", "I", "T", "R"):
            if st[s] is not None:
                out.add(s)
        if st["O"] is not None:
            # after its first cycle a result is in O only because it was not taken
            out.add("O1" if self.model.o_first else "Oh")
        return out

    def _mismatch(self, what, got, want):
        """Every differing cycle is counted; the first three per output are
        reported with the model's stage occupancy."""
        self.mismatches[what] += 1
        if self.mismatches[what] <= 3:
            self.stats.error(f"cycle {self.cycle}: {what} {int(got)}, the chapter's stage "
                             f"model gives {int(want)} (stages {sorted(self.phases())})")

    def observe(self, op, ready, flush, inject, accepted):
        d = self.dut
        m = self.model
        in_ready, out_valid, it = m.outputs(op, ready, flush)
        if op is not None and bool(int(d.in_ready_o.value)) != in_ready:
            self._mismatch("in_ready_o", int(d.in_ready_o.value), in_ready)
        if bool(int(d.out_valid_o.value)) != out_valid:
            self._mismatch("out_valid_o", int(d.out_valid_o.value), out_valid)
        if bool(int(d.iter_o.value)) != it:
            self._mismatch("iter_o", int(d.iter_o.value), it)
        if flush:
            for p in self.phases():
                self.flush_phases[p] += 1
        # this cycle's pulses against the expectation
        got = {h for c, h in self.stats.res_err_pulses if c == self.cycle}
        want = self.expected_pulses.pop(self.cycle, {})
        if got != set(want):
            tag = self.stats.res_err_tags.get(self.cycle)
            top = self.tag_ops.get(tag)
            who = f"; res_err_tag_o {tag}: {top.text()} ({top.kind}, iterating halves " \
                  f"{iterating_halves(top)})" if got and top is not None else ""
            self.stats.error(f"cycle {self.cycle}: res_err_o halves {sorted(got)}, expected "
                             f"{sorted(want)}{who}; injections so far "
                             f"{self.inject_log[-3:]}")
        elif want:
            tag = self.stats.res_err_tags.get(self.cycle)
            exp_tag = next(iter(want.values()))
            if tag != exp_tag:
                self.stats.error(f"cycle {self.cycle}: res_err_tag_o {tag}, the checked "
                                 f"operation's tag is {exp_tag}")
        if accepted:
            self.accept_cycles[id(op)] = self.cycle
            self.tag_ops[op.tag] = op
        # an injection of this cycle reaches a check made in this cycle
        if inject:
            self.inject_log.append((self.cycle, inject))
        for h in (0, 1):
            if (inject >> h) & 1:
                self.armed[h] = 1
        # the check of an operation the previous cycle's flush found in R
        late, self.late_checks = self.late_checks, []
        for cop in late:
            self._consume(cop)
        checks, _ = m.step(op if accepted else None, ready, flush)
        for cop, delay in checks:
            if delay == 2:
                self.late_checks.append(cop)  # its check cycle is the next one
            else:
                self._consume(cop)

    def _consume(self, cop):
        """A check of cop in this cycle: each iterated half takes its armed
        injection, which shows on res_err_o in the next cycle."""
        for h in iterating_halves(cop):
            if self.armed[h]:
                self.armed[h] = 0
                self.expected_pulses.setdefault(self.cycle + 1, {})[h] = cop.tag

    async def stream(self, ops, ready_fn=None, event_fn=None, max_cycles=200_000, tail=6):
        """Present ops back to back (each until accepted; a None item is one
        cycle with nothing presented). Per cycle
        ready_fn(h) gives out_ready_i (default: the harness's p_ready) and
        event_fn(h) gives (flush, inject mask). A flush drops what is
        outstanding.
        Returns after the last result is taken and tail more cycles."""
        ops = list(ops)
        k = 0
        start = self.cycle
        self.last_progress = self.cycle
        while k < len(ops) or self.outstanding:
            if k < len(ops) and ops[k] is None:
                self.last_progress = self.cycle
            if self.cycle - start > max_cycles:
                self.stats.error("stream: cycle limit reached")
                return
            if self.cycle - self.last_progress > cfg.HANG_CYCLES:
                self.stats.error(f"hang: {len(self.outstanding)} outstanding, no progress for "
                                 f"{cfg.HANG_CYCLES} cycles")
                return
            op = ops[k] if k < len(ops) else None
            rdy = ready_fn(self) if ready_fn else None
            flush, inj = event_fn(self) if event_fn else (0, 0)
            if inj:
                for p in self.phases() or {"idle"}:
                    self.inject_phases[p] += 1
                if self.late_checks:
                    self.inject_phases["late"] += 1
            accepted = await self._cycle(op=op, ready=rdy, flush=flush, inject=inj)
            if flush:
                self.flush_cycles.append(self.cycle)
                self.outstanding.clear()
                self.last_progress = self.cycle
                if op is not None:
                    k += 1  # dropped with the flush
                continue
            if accepted or op is None:
                k += 1
        for _ in range(tail):
            await self._cycle()
        left = {c: w for c, w in self.expected_pulses.items() if w and c <= self.cycle}
        if left:
            self.stats.error(f"expected res_err_o pulses never seen: {left}")
            self.expected_pulses.clear()
