"""Per-cycle policies of the lane bench's overlap streams (OverlapHarness):
out_ready_i bursts, flushes and residue injections placed by the phase the
stage model shows, and the random operation streams they run on."""

from div_stream import FMTS, special_op


class Bursts:
    """out_ready_i: runs of high and low cycles of random lengths."""

    def __init__(self, rng, p_low_run=0.08, max_low=30):
        self.rng, self.p, self.max_low = rng, p_low_run, max_low
        self.low_left = 0

    def __call__(self, h):
        if self.low_left:
            self.low_left -= 1
            return False
        if self.rng.random() < self.p:
            self.low_left = self.rng.randint(1, self.max_low)
            return False
        return True


class PhaseEvents:
    """Raises an event (a flush, or an injection of a random half set) when
    the target phase is occupied, targets in turn; "idle" is the empty lane,
    "late" the cycle after a flush that found an operation in the round
    stage (its check cycle; taken at once), min_occ the number of
    operations the lane must hold besides. A target
    not met within patience cycles is skipped (counted in skipped)."""

    def __init__(self, rng, targets, total, kind, min_occ=0, p=0.5, patience=2000):
        self.rng, self.targets, self.total, self.kind = rng, targets, total, kind
        self.min_occ, self.p, self.patience = min_occ, p, patience
        self.k = 0
        self.done = 0
        self.waited = 0
        self.skipped = 0

    def event(self, h):
        """(flush, inject mask) of this cycle."""
        if self.done >= self.total:
            return 0, 0
        target = self.targets[self.k % len(self.targets)]
        ph = h.phases()
        if target == "idle":
            hit = not ph
        elif target == "late":  # the check cycle after a flush that found R
            hit = bool(h.late_checks)
        else:
            hit = target in ph and len(h.model.occupancy()) >= self.min_occ
        self.waited += 1
        if hit and (target == "late" or self.rng.random() < self.p):
            self.k += 1
            self.done += 1
            self.waited = 0
            return (1, 0) if self.kind == "flush" else (0, self.rng.choice((1, 2, 3)))
        if self.waited > self.patience:
            self.k += 1
            self.skipped += 1
            self.waited = 0
        return 0, 0


class Both:
    """Flush events and injection events together (both may fall in one
    cycle)."""

    def __init__(self, *policies):
        self.policies = policies

    def __call__(self, h):
        flush = inj = 0
        for p in self.policies:
            f, i = p.event(h)
            flush |= f
            inj |= i
        return flush, inj


def random_stream(gen, rng, n, p_special=0.15, p_gap=0.0, gap=40):
    """n operations of random formats and operations, mostly iterating, some
    special; with p_gap, a gap of gap idle cycles (None items) before an
    operation, long enough for the lane to empty."""
    ops = []
    for _ in range(n):
        if rng.random() < p_gap:
            ops += [None] * gap
        fmt = rng.choice(FMTS)
        sqrt = rng.random() < 0.5
        ops.append(special_op(fmt, sqrt, rng) if rng.random() < p_special
                   else gen.normal_op(fmt, sqrt))
    return ops
