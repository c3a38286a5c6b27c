"""Cycle-exact driver, monitor and scoreboard for the FMA lane.

The lane sits in the wrapper ogv_fma_lane_tb, which packs its inputs into one
stimulus word and its outputs into one response word (one write and one read
per cycle keep the simulation fast).

Inputs are driven just after the falling clock edge and captured at the next
rising edge; outputs are sampled at the falling edge, half a cycle after the
rising edge that updated them. An input driven at falling edge k is expected
on out_valid_o/res_o/flags_o at falling edge k + 6 and, for the 32-bit and
16-bit formats, on early_valid_o/early_res_o at falling edge k + 5; FP64 has
no early output. The scoreboard is keyed by the cycle in which an output is
due, so a result one cycle early or late is reported as a missing and a
spurious output, and a valid with no input behind it is an error. Reset
clears every expectation: results of inputs before the reset must never
appear.
"""

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import lane_ref as ref

LATENCY = 6
EARLY_LATENCY = 5
FLAG_W = 5
FLAG_MASK = (1 << FLAG_W) - 1
MAX_REPORTS = 25
WORD_MASK = (1 << 64) - 1

# Stimulus word of ogv_fma_lane_tb: {c, b, a, op, in_valid}.
STIM_OP_LSB = 1
STIM_A_LSB = 10
STIM_B_LSB = 74
STIM_C_LSB = 138
STIM_DOT_LSB = 202  # fma_dot_t {en, fmt_a, fmt_b}: FDOT4 beats (dot_gen.py)
# Response word: {early_res, res, flags, early_valid, out_valid}.
RESP_FLAGS_LSB = 2
RESP_RES_LSB = 12
RESP_EARLY_LSB = 76
RESP_RES_ERR = 140  # the beat on res_o had a residue error
RESP_CHK_LSB = 141  # residue checker error pulses of this cycle (16 bits)
CHK_NAMES = ["format", "align1", "align2", "mul", "add", "lza", "norm", "round"]
RESP_FLAGS_MASK = (1 << (2 * FLAG_W)) - 1


class LaneItem:
    """One lane input and its expected result."""

    __slots__ = ("label", "rm", "neg_prod", "neg_add", "no_add", "a", "b", "c",
                 "op", "res", "flags", "note", "stim")

    def __init__(self, label, rm, neg_prod, neg_add, no_add, a, b, c, note=""):
        fmt, widen = ref.LABEL_FMT[label]
        self.label = label
        self.rm = rm
        self.neg_prod = neg_prod
        self.neg_add = neg_add
        self.no_add = no_add
        self.a, self.b, self.c = a, b, c
        self.op = ref.encode_op(fmt, widen, rm, neg_prod, neg_add, no_add)
        self.res, self.flags = ref.lane_expected(
            label, rm, neg_prod, neg_add, no_add, a, b, c
        )
        self.note = note
        self.stim = self.pack()

    def pack(self):
        """Stimulus word with in_valid set."""
        return (1 | (self.op << STIM_OP_LSB) | (self.a << STIM_A_LSB) | (self.b << STIM_B_LSB)
                | (self.c << STIM_C_LSB))

    def text(self):
        return (
            f"{ref.op_text(self.label, self.rm, self.neg_prod, self.neg_add, self.no_add)} "
            f"op=0x{self.op:03x} a=0x{self.a:016x} b=0x{self.b:016x} c=0x{self.c:016x}"
            + (f" [{self.note}]" if self.note else "")
        )


class LaneStats:
    """Per-format counts of element triples checked and mismatching."""

    def __init__(self):
        self.vectors = {label: 0 for label in ref.ALL_LABELS}
        self.mismatches = {label: 0 for label in ref.ALL_LABELS}
        self.early_mismatches = {label: 0 for label in ref.ALL_LABELS}
        self.protocol_errors = 0
        self.residue_errors = 0
        self.reports = []

    def report(self, line, log):
        if len(self.reports) < MAX_REPORTS:
            log.error(line)
        self.reports.append(line)

    def failures(self):
        return (sum(self.mismatches.values()) + sum(self.early_mismatches.values())
                + self.protocol_errors + self.residue_errors)

    def table(self):
        lines = [f"{'format':8} {'vectors':>9} {'mismatches':>11} {'early':>6}"]
        for label in ref.ALL_LABELS:
            lines.append(f"{label:8} {self.vectors[label]:9d} {self.mismatches[label]:11d} "
                         f"{self.early_mismatches[label]:6d}")
        lines.append(f"protocol errors (latency, spurious or missing output): "
                     f"{self.protocol_errors}")
        lines.append(f"residue checker errors: {self.residue_errors}")
        return "\n".join(lines)

    def as_dict(self):
        return {
            "vectors": self.vectors,
            "mismatches": self.mismatches,
            "early_mismatches": self.early_mismatches,
            "protocol_errors": self.protocol_errors,
            "residue_errors": self.residue_errors,
            "reports": self.reports[:200],
        }


class LaneHarness:
    """Drives one input per call of step() and checks the outputs of that cycle."""

    def __init__(self, dut, stats=None):
        self.dut = dut
        self.log = dut._log
        self.stats = stats or LaneStats()
        self.cycle = 0
        self.due_out = {}
        self.due_early = {}
        self.idle_word = 0
        self.in_reset = True
        # Outputs are unspecified (random initial state) until a rising edge
        # has seen reset; checking starts with the first sample after it.
        self.checking = False
        # Handles looked up once: this loop runs for every cycle.
        self.clk_fall = FallingEdge(dut.clk)
        self.rst_ni = dut.rst_ni
        self.stim_i = dut.stim_i
        self.resp_o = dut.resp_o

    async def start(self, reset_cycles=4):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.stim_i.value = 0
        dut.rst_ni.value = 0
        await self.reset(reset_cycles)

    async def reset(self, cycles, inputs=()):
        """Synchronous reset for a number of cycles, in the middle of traffic.

        Reset is driven low together with the inputs of the next cycles, so it
        is low at exactly `cycles` rising edges. The inputs given are presented
        with in_valid_i high in those cycles; they must be dropped like every
        result already in flight.
        """
        inputs = list(inputs)
        for i in range(cycles):
            await self.step(inputs[i] if i < len(inputs) else None, rst_n=0)

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step(None)
        for due in (self.due_out, self.due_early):
            for cyc, item in sorted(due.items()):
                self.stats.protocol_errors += 1
                self.stats.report(f"no output for {item.text()} (due at cycle {cyc})", self.log)
            due.clear()

    async def step(self, item, rst_n=1):
        """Advance one cycle: check the outputs, then drive item (None: idle).

        rst_n is driven with the item and captured at the same rising edge;
        an item driven with rst_n low is expected to vanish.
        """
        await self.clk_fall
        self.cycle += 1
        if self.checking:
            self._check_outputs()
        if not rst_n:
            # Reset is captured at the next rising edge: every result still
            # in flight must vanish.
            self.due_out.clear()
            self.due_early.clear()
            self.checking = True
        if rst_n != (0 if self.in_reset else 1):
            self.rst_ni.value = rst_n
            self.in_reset = not rst_n
        if item is None:
            # Junk on the data inputs while idle (in_valid low, bit 0 clear):
            # it must never produce a result.
            self.idle_word = (self.idle_word * 6364136223846793005 + 1442695040888963407) & (
                WORD_MASK)
            self.stim_i.value = (self.idle_word << STIM_A_LSB) | ((self.idle_word & 0x1FF) << 1)
            return
        self.stim_i.value = item.stim
        if rst_n:
            self.due_out[self.cycle + LATENCY] = item
            if item.label in ref.EARLY_LABELS:
                self.due_early[self.cycle + EARLY_LATENCY] = item

    # -- monitor and scoreboard --------------------------------------------
    def _check_outputs(self):
        resp = int(self.resp_o.value)
        out_valid = resp & 1
        early_valid = (resp >> 1) & 1
        item = self.due_out.pop(self.cycle, None)
        early = self.due_early.pop(self.cycle, None)
        # A correct lane never mismatches a residue check, whatever the
        # operands, format or rounding mode.
        chk = (resp >> RESP_CHK_LSB) & 0xFFFF
        if chk:
            self.stats.residue_errors += 1
            names = [f"{CHK_NAMES[i % 8]}/{'narrow' if i >= 8 else 'wide'}"
                     for i in range(16) if (chk >> i) & 1]
            self.stats_report_residue("residue checker error: " + ", ".join(names))
        if out_valid and item is not None and (resp >> RESP_RES_ERR) & 1:
            self.stats.residue_errors += 1
            self.stats_report_residue(f"res_err_o set for {item.text()}")
        if out_valid and item is None:
            self.stats.protocol_errors += 1
            self.stats.report(
                f"cycle {self.cycle}: out_valid_o with no input 6 cycles before"
                + (" (reset low at that edge)" if self.in_reset else ""), self.log)
        elif item is not None and not out_valid:
            self.stats.protocol_errors += 1
            self.stats.report(
                f"cycle {self.cycle}: out_valid_o low, expected the result of {item.text()}",
                self.log)
        elif item is not None:
            self._compare(item, (resp >> RESP_RES_LSB) & WORD_MASK,
                          (resp >> RESP_FLAGS_LSB) & RESP_FLAGS_MASK, "res_o")
        if early_valid and early is None:
            self.stats.protocol_errors += 1
            self.stats.report(
                f"cycle {self.cycle}: early_valid_o with no 32/16-bit input 5 cycles before",
                self.log)
        elif early is not None and not early_valid:
            self.stats.protocol_errors += 1
            self.stats.report(
                f"cycle {self.cycle}: early_valid_o low, expected the early result of "
                f"{early.text()}", self.log)
        elif early is not None:
            self._compare(early, (resp >> RESP_EARLY_LSB) & WORD_MASK, None, "early_res_o")

    def stats_report_residue(self, what):
        # The checkers register their result: the beat concerned entered a
        # few cycles earlier, so the recent inputs are named.
        recent = [f"{c}: {it.text()}" for c, it in sorted(self.due_out.items())[:3]]
        self.stats.report(f"RESIDUE cycle {self.cycle}: {what}; next results due "
                          f"{'; '.join(recent) or 'none'}", self.log)

    def _compare(self, item, res, flags_word, port):
        label = item.label
        positions = ref.RES_POS[label]
        bad = 0
        for i, pos in enumerate(positions):
            got = ref.get_elem(res, pos)
            want = ref.get_elem(item.res, pos)
            got_fl = None if flags_word is None else (flags_word >> (FLAG_W * i)) & FLAG_MASK
            if got != want or (got_fl is not None and got_fl != item.flags[i]):
                bad += 1
                self.stats.report(
                    f"MISMATCH {port} element {i}: {item.text()}: expected "
                    f"0x{want:0{pos[1] // 4}x} flags {self._flag_text(item.flags[i])}, got "
                    f"0x{got:0{pos[1] // 4}x}"
                    + ("" if got_fl is None else f" flags {self._flag_text(got_fl)}"),
                    self.log)
        used = 0
        for lsb, width in positions:
            used |= ((1 << width) - 1) << lsb
        word_bad = False
        if res & ~used & ((1 << 64) - 1):
            word_bad = True
            self.stats.report(
                f"MISMATCH {port}: bits outside the result elements not zero: "
                f"0x{res:016x} for {item.text()}", self.log)
        if flags_word is not None and len(positions) == 1 and flags_word >> FLAG_W:
            word_bad = True
            self.stats.report(
                f"MISMATCH flags_o[1] not zero for FP64: "
                f"{self._flag_text(flags_word >> FLAG_W)} for {item.text()}", self.log)
        if word_bad and not bad:
            bad = 1
        if port == "res_o":
            self.stats.vectors[label] += len(positions)
            self.stats.mismatches[label] += bad
        else:
            self.stats.early_mismatches[label] += bad

    @staticmethod
    def _flag_text(fl):
        names = ["NX", "UF", "OF", "DZ", "NV"]
        on = [n for i, n in enumerate(names) if (fl >> i) & 1]
        return "{" + ",".join(on) + "}"

