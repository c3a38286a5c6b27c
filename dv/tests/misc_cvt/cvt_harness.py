"""Cycle-exact driver, monitor and scoreboard of ogv_misc_cvt (through
ogv_misc_cvt_tb, one stimulus and one response word).

Inputs are driven just after the falling clock edge and captured at the next
rising edge; outputs are read at the falling edge before the next inputs are
driven. An input driven at falling edge k must appear on out_valid_o,
res_o and flags_o at falling edge k + CVT_LAT (the package latency, read
from the wrapper) and at no other edge: the scoreboard is keyed by the cycle
an output is due, so an early, late, missing or spurious out_valid_o is an
error, and a valid input every cycle must give a valid output every cycle.

Residue checks (misc and convert pipe chapter, Residue checking), with
CvtHarness(dut, residue=True): in every cycle ``res_err_o`` and
``chk_err_o`` must be zero unless an armed injection was taken; a core
without these ports (``inj_i``, ``res_err_o``, ``chk_err_o``) fails the
test that asks for the checks. An injection (``inj_i``, driven with step(inj=(checker, slot)))
arms the harness's copy of the core's armed flip; the next input that the
checker checks in that slot (slot active and used by the pair; rounder: an
FP destination, normalizer: an integer source, FP-to-integer path: an
integer destination) takes it, so ``res_err_o[slot]`` must be high with its
output (cycle k + CVT_LAT) and ``chk_err_o[3 slot + checker]`` in the cycle
after, each for that one cycle, and no other bit. A new injection replaces
one not yet taken; reset() clears it. The conversions each checker checked
are counted per checker.
"""

import collections

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import cvt_ref as ref

MAX_REPORTS = 25
STIM_STYPE, STIM_DTYPE, STIM_RM, STIM_ACT, STIM_SRC, STIM_INJ, STIM_F8 = 1, 4, 7, 10, 12, 76, 82
RESP_RES, RESP_FLAGS, RESP_RES_ERR, RESP_CHK_ERR = 1, 65, 75, 77
# converter checkers (misc and convert pipe chapter, Residue checking) and
# their residue block codes (registers chapter)
CHK_RND, CHK_NORM, CHK_INT = 0, 1, 2
CHK_NAMES = ["rounder", "normalizer", "FP to integer"]
CHK_BLOCK = {CHK_RND: 7, CHK_NORM: 10, CHK_INT: 11}
NCHK_SLOT = 3


def checks(chk, slot, stype, dtype, act, f8=ref.NO_F8):
    """True when checker chk of slot checks this conversion (an FP8 side is
    an FP type: the rounder checks every FP8 conversion)."""
    if slot not in ref.slots(stype, dtype, f8) or not (act >> slot) & 1:
        return False
    if chk == CHK_RND:
        return ref.V.is_fp(dtype)
    if chk == CHK_NORM:
        return not ref.V.is_fp(stype)
    return not ref.V.is_fp(dtype)


def inj_word(chk, slot):
    """ogv_pkg::res_inj_t {valid, block[3:0], sub}."""
    return 1 << 5 | CHK_BLOCK[chk] << 1 | slot


class CvtItem:
    __slots__ = ("stype", "dtype", "rm", "act", "src", "res", "flags", "note", "stim", "f8",
                 "dwidth")

    def __init__(self, stype, dtype, rm, act, src, note="", f8=ref.NO_F8):
        """f8: the converter's f8_i {en, fmt, sat}; with en clear, fmt and sat
        are driven as given and must be ignored."""
        self.stype, self.dtype, self.rm, self.act, self.src = stype, dtype, rm, act, src
        self.f8 = f8 if f8[0] else ref.NO_F8
        self.dwidth = ref.width(dtype, self.f8)
        self.res, self.flags = ref.expected(stype, dtype, rm, act, src, self.f8)
        self.note = note
        f8w = f8[0] << 2 | f8[1] << 1 | f8[2]
        self.stim = (1 | stype << STIM_STYPE | dtype << STIM_DTYPE | rm << STIM_RM
                     | act << STIM_ACT | src << STIM_SRC | f8w << STIM_F8)

    @property
    def label(self):
        return ref.label(self.stype, self.dtype, self.f8)

    def nconv(self):
        return sum((self.act >> s) & 1 for s in ref.slots(self.stype, self.dtype, self.f8))

    def text(self):
        f8 = f" f8={self.f8}" if self.f8[0] else ""
        return (f"{self.label} {ref.C.RM_NAMES[self.rm]} act={self.act} src=0x{self.src:016x}"
                + f8 + (f" [{self.note}]" if self.note else ""))


class CvtStats:
    def __init__(self):
        self.conv = collections.Counter()
        self.mismatches = collections.Counter()
        self.checked = collections.Counter()  # conversions per checker
        self.residue_errors = 0  # error bits not caused by an injection
        self.errors = []
        self.protocol_errors = 0

    def error(self, msg):
        if len(self.errors) < MAX_REPORTS:
            self.errors.append(msg)
        elif len(self.errors) == MAX_REPORTS:
            self.errors.append("further errors not listed")

    def as_dict(self):
        return {"conv": dict(self.conv), "mismatches": dict(self.mismatches),
                "protocol_errors": self.protocol_errors, "errors": len(self.errors),
                "checked": {CHK_NAMES[k]: v for k, v in sorted(self.checked.items())},
                "residue_errors": self.residue_errors}

    def table(self):
        lines = [f"{'pair':12} {'conversions':>11} {'mismatches':>10}"]
        order = [ref.label(s, d) for s, d in ref.PAIRS]
        order += sorted(lb for lb in self.conv if lb not in order)
        for lb in order:
            if self.conv[lb]:
                lines.append(f"{lb:12} {self.conv[lb]:11d} {self.mismatches[lb]:10d}")
        lines.append(f"protocol errors: {self.protocol_errors}")
        if sum(self.checked.values()) or self.residue_errors:
            lines.append("conversions checked per residue checker: "
                         + ", ".join(f"{CHK_NAMES[k]} {self.checked[k]}"
                                     for k in range(NCHK_SLOT))
                         + f"; residue errors without an injection: {self.residue_errors}")
        return "\n".join(lines)


class CvtHarness:
    def __init__(self, dut, residue=False):
        self.dut = dut
        self.residue = residue
        self.stats = CvtStats()
        self.cycle = 0
        self.due = {}
        self.lat = None
        self.armed = None  # (checker, slot) of an injection not yet taken
        self.err_due = {}  # cycle: expected res_err_o bits
        self.chk_due = {}  # cycle: expected chk_err_o bits
        self.taken = []  # (input cycle, checker, slot, item) of the injections taken

    async def start(self):
        d = self.dut
        d.stim_i.value = 0
        d.rst_ni.value = 0
        Clock(d.clk, 10, unit="ns").start(start_high=False)
        await ClockCycles(d.clk, 5)
        await FallingEdge(d.clk)
        d.rst_ni.value = 1
        self.lat = int(d.cvt_lat_o.value)
        if self.lat < 1:
            self.stats.error(f"CVT_LAT is {self.lat}: the converter is not pipelined")
        if self.residue:
            try:
                for port in ("inj_i", "res_err_o", "chk_err_o"):
                    getattr(d.u_cvt, port)
            except AttributeError as exc:
                self.stats.error(f"cannot run the residue checks: the converter core has "
                                 f"no residue ports ({exc})")
                self.residue = None  # not observed; the test fails on the error
        d._log.info("ogv_misc_cvt_pkg CVT_LAT = %d cycles", self.lat)

    def _observe_residue(self, word):
        st = self.stats
        err = (word >> RESP_RES_ERR) & 3
        chk = (word >> RESP_CHK_ERR) & ((1 << 2 * NCHK_SLOT) - 1)
        want_err = self.err_due.pop(self.cycle, 0)
        want_chk = self.chk_due.pop(self.cycle, 0)
        if err != want_err or chk != want_chk:
            if not want_err and not want_chk:
                st.residue_errors += 1
            st.error(f"cycle {self.cycle}: res_err_o {err:02b} chk_err_o {chk:06b}, expected "
                     f"{want_err:02b} {want_chk:06b}")

    def _observe(self):
        st = self.stats
        word = int(self.dut.resp_o.value)
        if self.residue:
            self._observe_residue(word)
        valid = word & 1
        item = self.due.pop(self.cycle, None)
        if item is None:
            if valid:
                st.protocol_errors += 1
                st.error(f"cycle {self.cycle}: out_valid_o with no input due")
            return
        if not valid:
            st.protocol_errors += 1
            st.error(f"cycle {self.cycle}: out_valid_o low, {item.text()} due")
            return
        res = (word >> RESP_RES) & ref.MASK64
        fw = word >> RESP_FLAGS
        flags = (fw & 0x1F, (fw >> 5) & 0x1F)
        bad = []
        for s in (0, 1):
            mine = (res >> (32 * s)) & 0xFFFFFFFF
            want = (item.res >> (32 * s)) & 0xFFFFFFFF
            if s == 0 and item.dwidth == 64:
                mine, want = res, item.res
            elif s == 1 and item.dwidth == 64:
                mine = want = 0
            if mine != want or flags[s] != item.flags[s]:
                bad.append(s)
        active = [s for s in ref.slots(item.stype, item.dtype, item.f8)
                  if (item.act >> s) & 1]
        st.conv[item.label] += len(active)
        if bad:
            st.mismatches[item.label] += max(1, len([s for s in bad if s in active]))
            st.error(f"cycle {self.cycle}: {item.text()}: res=0x{res:016x} flags="
                     f"{flags[0]:02x}/{flags[1]:02x}, expected 0x{item.res:016x} "
                     f"{item.flags[0]:02x}/{item.flags[1]:02x} (slots {bad})")

    async def step(self, item, inj=None):
        """One cycle: check the output due now, drive item (None: a bubble)
        and, with inj = (checker, slot), a residue injection request."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self._observe()
        stim = 0 if item is None else item.stim
        if inj is not None and self.residue:
            stim |= inj_word(*inj) << STIM_INJ
        self.dut.stim_i.value = stim
        if item is not None:
            self.due[self.cycle + self.lat] = item
        if item is not None and self.residue:
            for k in range(NCHK_SLOT):
                for s in (0, 1):
                    if checks(k, s, item.stype, item.dtype, item.act, item.f8):
                        self.stats.checked[k] += 1
            if self.armed is not None and checks(*self.armed, item.stype, item.dtype,
                                                 item.act, item.f8):
                k, s = self.armed
                due = self.cycle + self.lat
                self.err_due[due] = self.err_due.get(due, 0) | 1 << s
                self.chk_due[due + 1] = self.chk_due.get(due + 1, 0) | 1 << (NCHK_SLOT * s + k)
                self.taken.append((self.cycle, k, s, item))
                self.armed = None
        if inj is not None and self.residue:
            self.armed = inj  # applies to inputs after the request's cycle

    async def reset(self, cycles=3):
        """Reset with the pipeline and the armed injection cleared: nothing
        driven before it may appear after it."""
        d = self.dut
        await FallingEdge(d.clk)
        self.cycle += 1
        self._observe()
        d.rst_ni.value = 0
        d.stim_i.value = 0
        for _ in range(cycles):
            await FallingEdge(d.clk)
            self.cycle += 1
        d.rst_ni.value = 1
        self.due.clear()
        self.err_due.clear()
        self.chk_due.clear()
        self.armed = None

    async def drain(self):
        for _ in range(self.lat + 5):
            await self.step(None)
        if self.due or self.err_due or self.chk_due:
            self.stats.error(f"{len(self.due)} outputs, {len(self.err_due) + len(self.chk_due)} "
                             f"residue error cycles never checked")
