"""Tree-order reductions raise only the flags of the combines the order
performs (programming model, Reductions: stage B at distance d combines only
lanes l < d, stage C only positions p < d of lane 0; the flags are the OR
over the adds or compares performed, the seed's included; a trap is taken
only when an enabled flag is among them).

Cases, each against the model's tree order (dv/model/reduce.py):

- REDUSUM, RNE, VL 4, seed 1.0: FP32 and FP16 elements [qNaN, 1.0, +inf,
  -inf] (performed: qNaN + inf, 1 + -inf, then adds of a NaN: no flag) and
  FP32 [qNaN, 1.0, MAX, MAX] (performed: qNaN + MAX, 1 + MAX, inexact, then
  adds of a NaN: NX only); without trap enables, with SETTRAP NV|OF (no
  trap) and, for the last, with NX enabled too (a trap: NX is among them).
- Drawn vectors for REDUSUM, REDMAX, REDMIN in FP64, FP32, FP16 and BF16
  and the widening sums of FP16 and BF16, at a VL that leaves a lane word
  partly active, at one whole beat and at a beat and a half: active
  elements from a pool of quiet NaNs, infinities of both signs, the largest
  finite values of both signs, ones, values that are inexact when added to
  one, zeros and subnormals; elements at or above VL from a pool of
  signaling NaNs, infinities and largest values. A vector is kept for a
  target flag (NV, OF or NX) when the order performs no combine that raises
  it while a combine the order leaves out (of two lanes at or above the
  distance in stage B, or of two positions at or above the distance or of
  another lane in stage C; for REDMAX and REDMIN also of an element at or
  above VL) would: the selection's full tree, in which every lane and
  position combines with the one at the distance (the last ones with none,
  or wrapping). An add never
  underflows (a tiny sum is exact), so no vector targets UF; the subnormal
  values of the pool check that none is raised. Each vector runs with
  its target flag's trap enabled (no trap when the model's flags lack it:
  an OK response with the performed flags).

Every response (status, flags, cause, element) is compared with the model
by the scoreboard; each result and the undisturbed rest of the destination
are compared where they land (dv/env/ogv_red_base.py)."""

import pyuvm

from env.ogv_red_base import OgvRedBase, RedCase
from env.ogv_red_full_tree import FullTree
from env.ogv_red_pair_trace import PairTrace
from model import consts as C
from model import encode as E
from model import reduce as R
from model.fpexact import GEOM

W = C.FMT_WIDTH
FMTS = (C.FP64, C.FP32, C.FP16, C.BF16)
TARGETS = {R.REDUSUM: (C.NV, C.OF, C.NX), R.REDMAX: (C.NV,), R.REDMIN: (C.NV,)}
TRIES = 300


def vals(fmt):
    """Named values of a format (bit patterns)."""
    eb, mb = GEOM[fmt]
    w = W[fmt]
    s = 1 << (w - 1)
    einf = ((1 << eb) - 1) << mb
    bias = (1 << (eb - 1)) - 1
    return dict(qnan=einf | (1 << (mb - 1)), snan=einf | 1, inf=einf, ninf=s | einf,
                max=einf - 1, nmax=s | (einf - 1), one=bias << mb, none=s | (bias << mb),
                tiny=(bias - mb - 2) << mb, zero=0, sub=1, nsub=s | 3)


def has_discarded(elems, nlanes, width):
    """True when the full tree (either form) combines a pair of element sets
    that the order does not: only then can a vector's flags tell them apart."""
    sym = [frozenset((i,)) for i in range(len(elems))]
    order = PairTrace()
    R.tree(order, sym, None, nlanes, width)
    for wrap in (False, True):
        full = FullTree(R.REDUSUM, C.FP32, C.RNE, wrap)
        full.comb = PairTrace()
        full.run(sym, nlanes, width)
        if full.comb.pairs - order.pairs:
            return True
    return False


@pyuvm.test()
class TestRedTreeFlags(OgvRedBase):
    def issue_cases(self):
        f32, f16 = vals(C.FP32), vals(C.FP16)
        specials32 = [f32["qnan"], f32["one"], f32["inf"], f32["ninf"]]
        specials16 = [f16["qnan"], f16["one"], f16["inf"], f16["ninf"]]
        maxes = [f32["qnan"], f32["one"], f32["max"], f32["max"]]
        out = []
        for en in (0, C.NV | C.OF):
            out.append((RedCase(R.REDUSUM, C.FP32, 1, 4, specials32, f32["one"],
                                label="qNaN, 1, inf, -inf"), en))
            out.append((RedCase(R.REDUSUM, C.FP16, 1, 4, specials16, f16["one"],
                                label="qNaN, 1, inf, -inf"), en))
        for en in (0, C.NV | C.OF, C.NV | C.OF | C.NX):
            out.append((RedCase(R.REDUSUM, C.FP32, 1, 4, maxes, f32["one"],
                                label="qNaN, 1, MAX, MAX"), en))
        return out

    def vls(self, width, vmax):
        e = 64 * self.g.nlanes // width
        p = 64 // width
        out = {min(vmax, p + 1 if p + 1 < e else max(1, e - 1)), min(vmax, e),
               min(vmax, e + e // 2 + 1)}
        return sorted(out)

    def draw(self, rng, funct, fmt, widen, vl, vmax, target):
        """A vector (VLMAX elements, seed) for the target flag, or None."""
        v = vals(fmt)
        act = [v["qnan"]] * 4 + [v[k] for k in ("inf", "ninf", "max", "nmax", "one", "none",
                                                "tiny", "zero", "sub", "nsub")]
        poison = [v[k] for k in ("snan", "inf", "ninf", "max", "nmax", "qnan")]
        afmt = C.FP32 if widen else fmt
        av = vals(afmt)
        width = W[afmt]
        per_beat = 64 * self.g.nlanes // width
        touched = min(-(-vl // per_beat) * per_beat, vmax)
        if funct != R.REDUSUM and touched == vl:
            return None  # no element at or above VL in the touched beats
        if not has_discarded([0] * (vl if funct == R.REDUSUM else touched), self.g.nlanes,
                             width):
            return None
        for _ in range(TRIES):
            el = [rng.choice(act) for _ in range(vl)]
            el += [rng.choice(poison) for _ in range(vmax - vl)]
            seed = rng.choice((av["one"], av["qnan"], av["zero"], av["tiny"]))
            _, flags, _ = R.reduce_values(funct, fmt, el[:vl], seed, C.RNE, self.g.nlanes,
                                          bool(widen))
            if flags & target:
                continue
            # REDMAX, REDMIN: an active signaling NaN is always compared, so the
            # elements at or above VL of the touched beats take part
            full = el[:vl] if funct == R.REDUSUM else el[:touched]
            if widen:
                full = [R.widen_exact(fmt, x) for x in full]
            for wrap in (False, True):
                if FullTree(funct, afmt, C.RNE, wrap).run(full, self.g.nlanes, width) & target:
                    return el, seed, flags
        return None

    def drawn_cases(self, rng):
        combos = [(fn, f, 0) for f in FMTS for fn in (R.REDUSUM, R.REDMAX, R.REDMIN)]
        combos += [(R.REDUSUM, f, 1) for f in (C.FP16, C.BF16)]
        out, missing = [], []
        for funct, fmt, widen in combos:
            vmax = self.vlmax(W[fmt], 1)
            width = 32 if widen else W[fmt]
            for vl in self.vls(width, vmax):
                for target in TARGETS[funct]:
                    got = self.draw(rng, funct, fmt, widen, vl, vmax, target)
                    name = (f"{R.NAMES[funct]}{'.W' if widen else ''} {C.FMT_NAMES[fmt]} "
                            f"VL {vl} target 0x{target:02x}")
                    if got is None:
                        missing.append(name)
                        continue
                    el, seed, flags = got
                    lab = f"target 0x{target:02x}, performed flags 0x{flags:02x}"
                    # with the target's trap enabled: an OK response with the
                    # performed flags and the result, or a trap when it is raised
                    out.append((RedCase(funct, fmt, 1, vl, el, seed, widen=widen, label=lab),
                                target))
        return out, missing, combos

    async def run_trap_cases(self, cases, rng, name):
        """Run (case, enables) pairs in batches of one enable value: SETTRAP
        first, CLRTRAP behind every reduction (a trapping one leaves its
        destination as it was), SETTRAP 0 before the result store."""
        groups = {}
        for c, en in cases:
            c.extra = [E.clrtrap()]
            groups.setdefault(en, []).append(c)
        bad = 0
        window = 0
        for en, group in sorted(groups.items()):
            for n in range(0, len(group), 8):
                batch = group[n:n + 8]
                frames, res = self.batch_frames(batch, rng, window)
                window += 1
                frames = [E.settrap(en)] + frames[:-3] + [E.settrap(0)] + frames[-3:]
                await self.send(frames)
                await self.drain()
                if not self.check_results(batch, res):
                    bad += 1
        self.logger.info(f"{name}: {len(cases)} reductions, {bad} batches with a wrong result")
        return bad

    async def body(self):
        rng = self.cfg.rng("redtree")
        await self.run_trap_cases(self.issue_cases(), rng, "the tree-order special cases")
        cases, missing, _ = self.drawn_cases(rng)
        self.logger.info(f"{len(missing)} operation, format, VL and target choices without "
                         f"a vector (the order leaves no combine out there, or no candidate "
                         f"told them apart): {', '.join(missing)}")
        # sums and compares both have drawn vectors (FP16 and BF16 have
        # combines the order leaves out in both configurations)
        found = {c.funct for c, _ in cases}
        self.check(found == set(TARGETS), f"drawn vectors only for functions {sorted(found)}")
        await self.run_trap_cases(cases, rng, "drawn vectors")
