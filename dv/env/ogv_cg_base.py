"""Base of the top-level clock gating and quiesce tests: the base test plus
the quiesce monitor (ogv_quiesce_mon) and the steps these tests share:
reading the gated-cycle counters PERF_GATED(r) with the core cycle of each
read, comparing two readings with the clock gating chapter's rules
(dv/model/cg.py), and one quiesce handshake with the checks made while the
block is quiesced (STATUS.QUIESCED, every present region gated in every
cycle, the register block answering, the scrubber's walk held)."""

from model import cg as G
from model import consts as C
from model import scrub as S

from .ogv_base_test import OgvBaseTest
from .ogv_quiesce_mon import OgvQuiesceMon

# a counter read samples the core counter inside the register access; the
# access's end is seen on pclk edges (4 core cycles apart), so two readings'
# windows are known to within a few cycles
TOL = 8


class OgvCgBase(OgvBaseTest):
    def build_phase(self):
        super().build_phase()
        self.qmon = OgvQuiesceMon("qmon", self, self.dut, self.cfg, self.env)

    def check_phase(self):
        if self.qmon.missing:
            self.failures.append(self.qmon.missing)
        self.failures += self.qmon.errors
        super().check_phase()

    # ------------------------------------------------------------ counters
    async def read_gated(self):
        """[(value, core cycle after the read)] for the seven regions."""
        out = []
        for r in range(G.NREGION):
            v = await self.reg_read(G.REG_PERF_GATED0 + 4 * r)
            out.append((v, self.probe.cycle))
        return out

    def gated_delta(self, before, after):
        """[(gated cycles, window cycles)] per region between two readings."""
        return [((a[0] - b[0]) & 0xFFFFFFFF, a[1] - b[1]) for b, a in zip(before, after)]

    def check_counts(self, label, delta, used, min_on=None, min_gated=None):
        """Unused present regions counted every cycle of their window (within
        TOL); used regions counted fewer than the window by at least
        min_on[r] cycles and at least min_gated[r] cycles; the absent region
        reads 0 (its delta is 0)."""
        min_on = min_on or {}
        min_gated = min_gated or {}
        pres = G.present(self.g)
        for r in range(G.NREGION):
            got, win = delta[r]
            name = G.NAMES[r]
            if r not in pres:
                self.check(got == 0, f"{label}: PERF_GATED({r}) ({name}, absent) moved by {got}")
                continue
            if r not in used:
                self.check(abs(got - win) <= TOL,
                           f"{label}: PERF_GATED({r}) ({name}, unused) counted {got} of a "
                           f"{win}-cycle window, expected every cycle (+-{TOL})")
                continue
            on = min_on.get(r, 1)
            self.check(got <= win - on + TOL,
                       f"{label}: PERF_GATED({r}) ({name}, used) counted {got} of {win} "
                       f"cycles; it must have run at least {on}")
            lo = min_gated.get(r, 0)
            self.check(got >= lo, f"{label}: PERF_GATED({r}) ({name}, used) counted {got}, "
                                  f"expected at least {lo} (its idle stretches)")

    async def all_gated_check(self, label, cycles=200):
        """Every present region gated in every cycle of a window."""
        b = await self.read_gated()
        await self.cycles(cycles)
        a = await self.read_gated()
        self.check_counts(label, self.gated_delta(b, a), used=set())

    # ------------------------------------------------------------ quiesce
    async def quiesce(self, label, hold=200, checks=True, limit=20000, scrub=False):
        """Raise quiesce_req_i, wait for quiesce_ack_o (at most limit
        cycles), run the checks while quiesced, hold `hold` cycles, drop the
        request and wait for the acknowledge to fall. Returns the cycle of
        the acknowledge, or None."""
        d = self.dut
        d.quiesce_req_i.value = 1
        t0 = self.probe.cycle
        while not (d.quiesce_ack_o.value.is_resolvable and int(d.quiesce_ack_o.value) == 1):
            await self.cycles(1)
            if self.probe.cycle - t0 > limit:
                self.fail(f"{label}: no quiesce_ack_o {limit} cycles after the request")
                d.quiesce_req_i.value = 0
                return None
        t_ack = self.probe.cycle
        self.probe.last_progress = t_ack
        if checks:
            st = await self.reg_read(C.REG_STATUS)
            self.check(st & G.STAT_QUIESCED, f"{label}: STATUS 0x{st:x} lacks QUIESCED")
            rid = await self.reg_read(C.REG_ID)
            self.check(rid == C.OGV_ID, f"{label}: REG_ID 0x{rid:x} while quiesced")
            if scrub:
                s0 = await self.reg_read(S.REG_SCRUB_STATUS)
            await self.all_gated_check(f"{label} (quiesced)", max(hold, 64))
            if scrub:
                s1 = await self.reg_read(S.REG_SCRUB_STATUS)
                self.check(s0 == s1, f"{label}: SCRUB_STATUS 0x{s0:x} -> 0x{s1:x} while "
                                     f"quiesced (the walk must hold)")
        else:
            await self.cycles(hold)
        self.probe.last_progress = self.probe.cycle
        d.quiesce_req_i.value = 0
        for _ in range(4):
            await self.cycles(1)
            if int(d.quiesce_ack_o.value) == 0:
                break
        else:
            self.fail(f"{label}: quiesce_ack_o did not fall after the request fell")
        if checks:
            st = await self.reg_read(C.REG_STATUS)
            self.check(not st & G.STAT_QUIESCED, f"{label}: STATUS 0x{st:x} still QUIESCED")
        return t_ack
