"""Driver, monitor and scoreboard of ogv_div_lane (through ogv_div_lane_tb).

Inputs are driven just after the falling clock edge; the outputs are read in
the read-only phase of that time step, when they reflect the lane's state and
the inputs just driven, which is what the next rising edge samples. An
operation is accepted at a rising edge where in_valid_i and in_ready_o are
both high; a result leaves at a rising edge where out_valid_o and out_ready_i
are both high. The scoreboard keeps accepted operations in order: a valid
with nothing outstanding, a result or flags differing from the reference, or
a held result (valid without ready) that changes before it is accepted are
errors. Every cycle res_err_o is recorded; a pulse that the test did not
provoke with res_inj_i is an error.

The stream the harness runs is a list of items: DivOp (one operation), Gap(n)
(n idle cycles), Flush(k) (flush_i for one cycle, k cycles after the last
operation was accepted, with out_ready_i low meanwhile, so that the flush
finds the operation in its recurrence or holding its result), Inject(mask)
(res_inj_i = mask for one idle cycle). Flush(k, with_op) also presents
with_op in the flush cycle itself: the lane must drop it (divide and square
root chapter: an operation accepted in the flush cycle is dropped too), and
out_valid_o must be low in a flush cycle.

Latency of an operation: cycles from the rising edge that accepted it to the
first cycle its out_valid_o is high (1 = valid right after the accepting edge).

Every operation carries a tag (tag_i, its sequence number modulo 16) which
must come back on tag_o with its result (lane chapter: the tag rides with the
operation); the cycles in which iter_o (the recurrence-busy observable) is
high and the tag of every res_err_o pulse (res_err_tag_o) are recorded.
"""

import collections
import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import div_config as cfg
import div_ref as ref

MAX_REPORTS = 25
TAG_MASK = 0xF  # the wrapper's TAG_W = 4


class DivOp:
    """One lane operation and its expected result."""

    __slots__ = ("fmt", "sqrt", "rm", "act", "x", "y", "res", "flags", "note", "kind", "tag")

    def __init__(self, fmt, sqrt, rm, act, x, y, note="", kind="random"):
        self.fmt, self.sqrt, self.rm, self.act = fmt, bool(sqrt), rm, act
        self.x, self.y = x, y
        self.res, self.flags = ref.expected(fmt, sqrt, rm, act, x, y)
        self.note = note
        self.kind = kind
        self.tag = None

    @property
    def label(self):
        return ref.label(self.fmt, self.sqrt)

    def nelems(self):
        return sum((self.act >> h) & 1 for h in ref.halves(self.fmt))

    def text(self):
        return (f"{self.label} {ref.RM_NAMES[self.rm]} act={self.act} x=0x{self.x:016x} "
                f"y=0x{self.y:016x}" + (f" [{self.note}]" if self.note else ""))


class Gap:
    def __init__(self, n):
        self.n = n


class Flush:
    def __init__(self, k, with_op=None):
        self.k = k
        self.with_op = with_op


class Inject:
    def __init__(self, mask):
        self.mask = mask


class DivStats:
    """Per format and operation: elements checked, mismatches, latencies."""

    def __init__(self):
        self.elems = collections.Counter()
        self.mismatches = collections.Counter()
        self.lat = {}  # label -> [min, max, sum, count]
        self.lat_by_kind = {}  # (label, kind) -> [min, max, sum, count]
        self.errors = []
        self.flushes = collections.Counter()  # 'recurrence' | 'held' | 'idle'
        self.res_err_pulses = []  # (cycle, half)
        self.res_err_tags = {}  # cycle -> res_err_tag_o
        self.iter_cycles = []  # cycles with iter_o high

    def error(self, msg):
        if len(self.errors) < MAX_REPORTS:
            self.errors.append(msg)
        elif len(self.errors) == MAX_REPORTS:
            self.errors.append("further errors not listed")

    def add_latency(self, op, cycles):
        for key, table in ((op.label, self.lat), ((op.label, op.kind), self.lat_by_kind)):
            s = table.setdefault(key, [cycles, cycles, 0, 0])
            s[0] = min(s[0], cycles)
            s[1] = max(s[1], cycles)
            s[2] += cycles
            s[3] += 1

    def as_dict(self):
        return {
            "elems": dict(self.elems),
            "mismatches": dict(self.mismatches),
            "latency": {k: v for k, v in self.lat.items()},
            "latency_by_kind": {f"{k[0]}/{k[1]}": v for k, v in self.lat_by_kind.items()},
            "errors": len(self.errors),
            "flushes": dict(self.flushes),
            "res_err_pulses": len(self.res_err_pulses),
        }

    def table(self):
        lines = [f"{'format.op':12} {'elements':>9} {'mismatch':>9} {'lat min':>8} "
                 f"{'lat max':>8} {'lat mean':>9}"]
        for lb in ref.LABELS:
            if not self.elems[lb] and lb not in self.lat:
                continue
            mn, mx, sm, n = self.lat.get(lb, [0, 0, 0, 0])
            lines.append(f"{lb:12} {self.elems[lb]:9d} {self.mismatches[lb]:9d} {mn:8d} "
                         f"{mx:8d} {sm / n if n else 0:9.2f}")
        if self.flushes:
            lines.append(f"flushes: {dict(self.flushes)}")
        return "\n".join(lines)


class DivHarness:
    def __init__(self, dut, ready_seed=cfg.SEEDS["ready"], p_ready=1.0):
        self.dut = dut
        self.stats = DivStats()
        self.rng = random.Random(ready_seed)
        self.p_ready = p_ready
        self.cycle = 0
        self.outstanding = collections.deque()  # [op, accept_cycle, seen_value or None]
        self.expect_pulses = [0, 0]
        self.valid_cycle = {}  # id(op) -> cycle its out_valid_o rose
        self.flush_cycles = []  # cycles with flush_i high
        self.next_tag = 0

    async def start(self):
        d = self.dut
        for name in ("flush_i", "in_valid_i", "out_ready_i", "sqrt_i"):
            getattr(d, name).value = 0
        d.fmt_i.value = 0
        d.rm_i.value = 0
        d.act_i.value = 0
        d.x_i.value = 0
        d.y_i.value = 0
        d.res_inj_i.value = 0
        d.tag_i.value = 0
        d.rst_ni.value = 0
        Clock(d.clk, 10, unit="ns").start(start_high=False)
        await ClockCycles(d.clk, 5)
        await FallingEdge(d.clk)
        d.rst_ni.value = 1

    def _drive_op(self, op):
        d = self.dut
        if op.tag is None:
            op.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) & TAG_MASK
        d.tag_i.value = op.tag
        d.in_valid_i.value = 1
        d.fmt_i.value = op.fmt
        d.sqrt_i.value = int(op.sqrt)
        d.rm_i.value = op.rm
        d.act_i.value = op.act
        d.x_i.value = op.x
        d.y_i.value = op.y

    async def _cycle(self, op=None, ready=None, flush=0, inject=0):
        """One clock cycle: drive at the falling edge, observe in the read-only
        phase. Returns True when op (if given) is accepted at the next edge."""
        await FallingEdge(self.dut.clk)
        d = self.dut
        if op is not None:
            self._drive_op(op)
        else:
            d.in_valid_i.value = 0
        rdy = (self.rng.random() < self.p_ready) if ready is None else ready
        d.out_ready_i.value = int(rdy)
        d.flush_i.value = flush
        d.res_inj_i.value = inject
        await ReadOnly()
        self.cycle += 1
        err = int(d.res_err_o.value)
        for h in (0, 1):
            if (err >> h) & 1:
                self.stats.res_err_pulses.append((self.cycle, h))
        if err:
            self.stats.res_err_tags[self.cycle] = int(d.res_err_tag_o.value)
        if int(d.iter_o.value):
            self.stats.iter_cycles.append(self.cycle)
        accepted = op is not None and bool(int(d.in_ready_o.value))
        self.observe(op, rdy, flush, inject, accepted)
        if flush:
            if int(d.out_valid_o.value):
                self.stats.error(f"cycle {self.cycle}: out_valid_o high in a flush cycle")
            return False
        if int(d.out_valid_o.value):
            self._check_output(int(d.res_o.value), int(d.flags_o.value), rdy,
                               int(d.tag_o.value))
        if accepted:
            self.outstanding.append([op, self.cycle, None])
            self.last_progress = self.cycle
        return accepted

    def observe(self, op, ready, flush, inject, accepted):
        """Hook of a cycle's observation (read-only phase, before the
        output check); the overlap harness checks its stage model here."""

    def _check_output(self, res, flags_word, consumed, tag=None):
        st = self.stats
        if not self.outstanding:
            st.error(f"cycle {self.cycle}: out_valid_o with no operation outstanding "
                     f"(res=0x{res:016x})")
            return
        entry = self.outstanding[0]
        op, t_acc, seen = entry
        flags = (flags_word & 0x1F, (flags_word >> ref.FLAG_W) & 0x1F)
        if seen is None:
            st.add_latency(op, self.cycle - t_acc)
            self.valid_cycle[id(op)] = self.cycle
            bad = []
            for h in ref.halves(op.fmt):
                field = (res >> (32 * h)) & 0xFFFFFFFF if op.fmt != 0 else res
                want = (op.res >> (32 * h)) & 0xFFFFFFFF if op.fmt != 0 else op.res
                if (op.act >> h) & 1:
                    st.elems[op.label] += 1
                if field != want or flags[h] != op.flags[h]:
                    bad.append(h)
                    if (op.act >> h) & 1:
                        st.mismatches[op.label] += 1
            if op.fmt == 0 and flags[1] != 0:
                bad.append(1)
            if tag is not None and tag != op.tag:
                st.error(f"cycle {self.cycle}: {op.text()}: tag_o {tag}, the operation's tag "
                         f"is {op.tag}")
            if bad:
                st.error(f"cycle {self.cycle}: {op.text()}: res=0x{res:016x} flags="
                         f"{flags[0]:02x}/{flags[1]:02x}, expected res=0x{op.res:016x} flags="
                         f"{op.flags[0]:02x}/{op.flags[1]:02x} (halves {bad})")
            entry[2] = (res, flags_word, tag)
        elif seen != (res, flags_word, tag):
            st.error(f"cycle {self.cycle}: {op.text()}: held result, flags or tag changed "
                     f"before it was accepted (0x{seen[0]:016x} -> 0x{res:016x}, tag "
                     f"{seen[2]} -> {tag})")
        if consumed:
            self.outstanding.popleft()
            self.last_progress = self.cycle

    async def run(self, items):
        """Run a stream of items to the end and drain every outstanding result."""
        self.last_progress = self.cycle
        last_accept = self.cycle
        for item in items:
            if isinstance(item, DivOp):
                while not await self._cycle(op=item):
                    if self.cycle - self.last_progress > cfg.HANG_CYCLES:
                        self.stats.error(f"hang: {item.text()} not accepted and no result "
                                         f"for {cfg.HANG_CYCLES} cycles")
                        return
                last_accept = self.cycle
            elif isinstance(item, Gap):
                for _ in range(item.n):
                    await self._cycle()
            elif isinstance(item, Inject):
                await self._cycle(inject=item.mask)
                for h in (0, 1):
                    self.expect_pulses[h] += (item.mask >> h) & 1
            elif isinstance(item, Flush):
                while self.cycle - last_accept < item.k:
                    await self._cycle(ready=False)
                if not self.outstanding:
                    self.stats.flushes["idle"] += 1
                elif self.outstanding[0][2] is None:
                    self.stats.flushes["recurrence"] += 1
                else:
                    self.stats.flushes["held"] += 1
                await self._cycle(op=item.with_op, ready=False, flush=1)
                self.flush_cycles.append(self.cycle)
                self.outstanding.clear()
                self.last_progress = self.cycle
        await self.drain()

    async def drain(self, margin=20):
        self.last_progress = self.cycle
        while self.outstanding:
            await self._cycle()
            if self.cycle - self.last_progress > cfg.HANG_CYCLES:
                self.stats.error(f"hang: {len(self.outstanding)} results outstanding, none "
                                 f"for {cfg.HANG_CYCLES} cycles (first: "
                                 f"{self.outstanding[0][0].text()})")
                return
        for _ in range(margin):
            await self._cycle()

    def check_pulses(self):
        """Pulses on res_err_o against the injections the test made."""
        got = [sum(1 for _, h in self.stats.res_err_pulses if h == k) for k in (0, 1)]
        if got != self.expect_pulses:
            self.stats.error(f"res_err_o pulses per half {got}, expected {self.expect_pulses} "
                             f"(cycles {self.stats.res_err_pulses[:8]})")
