"""Base of the top-level trap tests: the base test plus a bus watch
(ogv_bus_watch) and the checks the trap tests share: a FLUSHED store never
reaches AW or W, a scenario's timing precondition held (a test whose
precondition did not hold has not tested its case and fails), and the
register file compared with the model right after a trap (check_vrf_now of
the base test)."""

from .ogv_base_test import OgvBaseTest
from .ogv_bus_watch import OgvBusWatch


class OgvTrapBase(OgvBaseTest):
    def build_phase(self):
        super().build_phase()
        self.watch = OgvBusWatch("watch", self, self.dut, self.cfg)

    def slot(self, reg, beat=0):
        """Register beat index of the programming model (slot = reg x BPR + beat)."""
        bpr = self.g.vlen // (64 * self.g.nlanes)
        return reg * bpr + beat

    def group_slots(self, reg, lmul):
        return range(self.slot(reg), self.slot(reg + lmul))

    def check_not_written(self, lo, nbytes, what):
        """No AW burst starts in, and no W byte lands in, [lo, lo + nbytes)."""
        hi = lo + nbytes
        aws = self.watch.aw_in(lo, hi)
        wr = self.watch.written_in(lo, hi)
        self.check(not aws and not wr,
                   f"{what}: {len(aws)} AW bursts and {len(wr)} W bytes in "
                   f"[0x{lo:x}, 0x{hi:x}), expected none")

    def check_precondition(self, cond, what):
        return self.check(cond, f"scenario precondition not met: {what}")

    def check_phase(self):
        self.failures += self.watch.errors + self.watch.w_unmatched()
        super().check_phase()
