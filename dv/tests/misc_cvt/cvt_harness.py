"""Cycle-exact driver, monitor and scoreboard of ogv_misc_cvt (through
ogv_misc_cvt_tb, one stimulus and one response word).

Inputs are driven just after the falling clock edge and captured at the next
rising edge; outputs are read at the falling edge before the next inputs are
driven. An input driven at falling edge k must appear on out_valid_o,
res_o and flags_o at falling edge k + CVT_LAT (the package latency, read
from the wrapper) and at no other edge: the scoreboard is keyed by the cycle
an output is due, so an early, late, missing or spurious out_valid_o is an
error, and a valid input every cycle must give a valid output every cycle.
"""

import collections

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import cvt_ref as ref

MAX_REPORTS = 25
STIM_STYPE, STIM_DTYPE, STIM_RM, STIM_ACT, STIM_SRC = 1, 4, 7, 10, 12
RESP_RES, RESP_FLAGS = 1, 65


class CvtItem:
    __slots__ = ("stype", "dtype", "rm", "act", "src", "res", "flags", "note", "stim")

    def __init__(self, stype, dtype, rm, act, src, note=""):
        self.stype, self.dtype, self.rm, self.act, self.src = stype, dtype, rm, act, src
        self.res, self.flags = ref.expected(stype, dtype, rm, act, src)
        self.note = note
        self.stim = (1 | stype << STIM_STYPE | dtype << STIM_DTYPE | rm << STIM_RM
                     | act << STIM_ACT | src << STIM_SRC)

    @property
    def label(self):
        return ref.label(self.stype, self.dtype)

    def nconv(self):
        return sum((self.act >> s) & 1 for s in ref.slots(self.stype, self.dtype))

    def text(self):
        return (f"{self.label} {ref.C.RM_NAMES[self.rm]} act={self.act} src=0x{self.src:016x}"
                + (f" [{self.note}]" if self.note else ""))


class CvtStats:
    def __init__(self):
        self.conv = collections.Counter()
        self.mismatches = collections.Counter()
        self.errors = []
        self.protocol_errors = 0

    def error(self, msg):
        if len(self.errors) < MAX_REPORTS:
            self.errors.append(msg)
        elif len(self.errors) == MAX_REPORTS:
            self.errors.append("further errors not listed")

    def as_dict(self):
        return {"conv": dict(self.conv), "mismatches": dict(self.mismatches),
                "protocol_errors": self.protocol_errors, "errors": len(self.errors)}

    def table(self):
        lines = [f"{'pair':12} {'conversions':>11} {'mismatches':>10}"]
        for s, d in ref.PAIRS:
            lb = ref.label(s, d)
            if self.conv[lb]:
                lines.append(f"{lb:12} {self.conv[lb]:11d} {self.mismatches[lb]:10d}")
        lines.append(f"protocol errors: {self.protocol_errors}")
        return "\n".join(lines)


class CvtHarness:
    def __init__(self, dut):
        self.dut = dut
        self.stats = CvtStats()
        self.cycle = 0
        self.due = {}
        self.lat = None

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
        d._log.info("ogv_misc_cvt_pkg CVT_LAT = %d cycles", self.lat)

    def _observe(self):
        st = self.stats
        word = int(self.dut.resp_o.value)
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
            if s == 0 and ref.WIDTH[item.dtype] == 64:
                mine, want = res, item.res
            elif s == 1 and ref.WIDTH[item.dtype] == 64:
                mine = want = 0
            if mine != want or flags[s] != item.flags[s]:
                bad.append(s)
        active = [s for s in ref.slots(item.stype, item.dtype) if (item.act >> s) & 1]
        st.conv[item.label] += len(active)
        if bad:
            st.mismatches[item.label] += max(1, len([s for s in bad if s in active]))
            st.error(f"cycle {self.cycle}: {item.text()}: res=0x{res:016x} flags="
                     f"{flags[0]:02x}/{flags[1]:02x}, expected 0x{item.res:016x} "
                     f"{item.flags[0]:02x}/{item.flags[1]:02x} (slots {bad})")

    async def step(self, item):
        """One cycle: check the output due now, drive item (None: a bubble)."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self._observe()
        if item is None:
            self.dut.stim_i.value = 0
        else:
            self.dut.stim_i.value = item.stim
            self.due[self.cycle + self.lat] = item

    async def drain(self):
        for _ in range(self.lat + 5):
            await self.step(None)
        if self.due:
            self.stats.error(f"{len(self.due)} outputs never checked")
