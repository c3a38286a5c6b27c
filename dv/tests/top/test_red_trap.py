"""Reduction traps: a reduction whose flags (the OR over every add or
compare, the seed's included) contain an enabled one traps with cause FP,
element 0 and the whole OR of its flags, whichever add raised it: OF from
an overflowing sum (in the tree and in the seed's add only), NV from
inf - inf and from a signaling NaN (also at the last element of an ordered
sum, and in REDMAX and REDMIN, where the NaN loses), NX from rounding, in
every format and in the widening sums. Enables that the reduction's flags
do not meet (DZ, UF: an add never raises them; a sum of subnormals is
exact) do not trap. Each trapping reduction follows the same reduction run
with the trap disabled, which leaves a result in the destination that the
trap must not change, and is followed by a younger store of the
destination and a younger FMA writing it (FLUSHED; the store never
reaches AXI), GETFLAGS (FLUSHED), CLRTRAP and GETFLAGS (the trapping
reduction's flags are not accrued). A second group of cases sends the
trapping reduction alone, with fresh old values in the destination (and a
case whose seed is the destination's own element 0), so the history
buffer's restore of the destination is what the register comparison after
each case sees (check_vrf_now)."""

import pyuvm

from env import ogv_red_stim as S
from env.ogv_stim import pack, rand_fp
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E
from model import reduce as R

ALL = C.NV | C.DZ | C.OF | C.UF | C.NX
MAXF = {C.FP64: 0x7FEFFFFFFFFFFFFF, C.FP32: 0x7F7FFFFF, C.FP16: 0x7BFF, C.BF16: 0x7F7F}
ONE = {C.FP64: 0x3FF0000000000000, C.FP32: 0x3F800000, C.FP16: 0x3C00, C.BF16: 0x3F80}
INF = {C.FP64: 0x7FF0000000000000, C.FP32: 0x7F800000, C.FP16: 0x7C00, C.BF16: 0x7F80}
SNAN = {C.FP64: 0x7FF4000000000000, C.FP32: 0x7FA00000, C.FP16: 0x7D00, C.BF16: 0x7FA0}
SRC, SEEDS, DST = 8, 16, 24
STORE_AREA = 0x30000


def sign(fmt, v):
    return v | (1 << (C.FMT_WIDTH[fmt] - 1))


@pyuvm.test()
class TestRedTrap(OgvTrapBase):
    def build(self, rng, fmt, funct, widen, pattern, vmax, vl):
        """(elements, seed) of a case pattern."""
        sfmt = C.FP32 if widen else fmt
        one, mx = ONE[fmt], MAXF[fmt]
        el = [one] * vmax
        seed = ONE[sfmt]
        if pattern == "of_tree":
            el = [mx] * vmax
        elif pattern == "of_seed":
            # the elements sum to MAX exactly (MAX and zeros); MAX + MAX in stage D
            el = [0] * vmax
            el[vl - 1] = mx
            seed = MAXF[sfmt]
        elif pattern == "inf_minus_inf":
            el[0], el[vl - 1] = INF[fmt], sign(fmt, INF[fmt])
        elif pattern == "snan_last":
            el[vl - 1] = SNAN[fmt]
        elif pattern == "snan_seed":
            seed = SNAN[sfmt]
        elif pattern == "inexact":
            el = [rand_fp(fmt, rng, p_special=0, p_sub=0) for _ in range(vmax)]
            seed = rand_fp(sfmt, rng, p_special=0, p_sub=0)
        elif pattern == "subnormal":
            el = S.vector("subnormal", fmt, vmax, rng)
            seed = S.seed("subnormal", sfmt, rng)
        elif pattern == "random":
            el = S.vector("random", fmt, vmax, rng)
            seed = rand_fp(sfmt, rng)
        return el, seed

    def case_list(self):
        cases = []  # (fmt, funct, widen, pattern, enables, lmul, vl_kind)
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            cases += [(fmt, R.REDUSUM, 0, "of_tree", C.OF, 2, "full"),
                      (fmt, R.REDUSUM, 0, "of_seed", C.OF, 1, "partial"),
                      (fmt, R.REDOSUM, 0, "inf_minus_inf", C.NV, 1, "full"),
                      (fmt, R.REDOSUM, 0, "snan_last", C.NV, 4, "partial"),
                      (fmt, R.REDMAX, 0, "snan_last", C.NV, 1, "full"),
                      (fmt, R.REDMIN, 0, "snan_seed", C.NV, 2, "one"),
                      (fmt, R.REDUSUM, 0, "inexact", C.NX, 8, "full"),
                      (fmt, R.REDOSUM, 0, "subnormal", C.UF | C.DZ, 2, "full"),
                      (fmt, R.REDMAX, 0, "random", C.DZ | C.OF | C.UF | C.NX, 1, "full")]
        for fmt in (C.FP16, C.BF16):
            cases += [(fmt, R.REDUSUM, 1, "snan_last", C.NV, 2, "partial"),
                      (fmt, R.REDOSUM, 1, "inexact", C.NX, 4, "full"),
                      (fmt, R.REDOSUM, 1, "inf_minus_inf", ALL, 1, "full"),
                      (fmt, R.REDUSUM, 1, "subnormal", C.UF | C.DZ, 1, "full")]
        return cases

    def setup(self, rng, n, fmt, funct, widen, pattern, lmul, vl_kind):
        g = self.g
        sew = C.FMT_WIDTH[fmt]
        vmax = lmul * g.vlen // sew
        vl = {"full": vmax, "one": 1}.get(vl_kind) or (
            rng.randint(2, vmax - 1) if vmax > 2 else vmax)
        el, seed = self.build(rng, fmt, funct, widen, pattern, vmax, vl)
        vb = g.vreg_bytes
        addr = 0x4000 + (n % 8) * 0x1000  # source, seeds (+0x800), old values (+0xC00)
        self.set_memory(addr, pack(el, sew))
        seeds = bytearray(rng.randbytes(8 * vb))
        dw = 32 if widen else sew
        seeds[0:dw // 8] = seed.to_bytes(dw // 8, "little")
        self.set_memory(addr + 0x800, bytes(seeds))
        self.set_memory(addr + 0xC00, rng.randbytes(8 * vb))  # old values of v24 .. v31
        frames = [E.setvl(8 * g.vlen // 64, 64, 8), E.load(SEEDS, addr + 0x800, sew=64),
                  E.load(DST, addr + 0xC00, sew=64),
                  E.setvl(vmax, sew, lmul), E.load(SRC, addr, sew=sew),
                  E.setvl(vl, sew, lmul)]
        res = R.reduce_values(funct, fmt, el[:vl], seed, C.RNE, g.nlanes, bool(widen))
        return frames, res[1], vl, sew

    async def body(self):
        rng = self.cfg.rng("redtrap")
        g = self.g
        traps = 0
        for n, (fmt, funct, widen, pattern, en, lmul, vlk) in enumerate(self.case_list()):
            setup, flags, vl, sew = self.setup(rng, n, fmt, funct, widen, pattern, lmul, vlk)
            expect = bool(flags & en)
            want = pattern not in ("subnormal", "random")
            self.check_precondition(expect == want, f"case {n} ({pattern}): flags "
                                    f"0x{flags:02x}, enables 0x{en:02x}")
            traps += expect
            red = lambda htag=0: E.reduction(funct, DST, SEEDS, SRC, fmt=fmt, widen=widen,  # noqa
                                             htag=htag)
            st = STORE_AREA + n * 0x200  # an address of its own per case
            younger = [E.store(DST, st, sew=sew),
                       E.fma(C.ADD, 0 if widen else DST, SRC, SRC, fmt=fmt)]
            frames = (setup + [E.clrflags(), E.settrap(0), red(), E.settrap(en),
                               red(htag=0x100 + n)] + younger
                      + [E.getflags(), E.clrtrap(htag=0x200 + n), E.getflags(htag=0x300 + n),
                         E.settrap(0)])
            self.watch.clear()
            await self.send(frames)
            await self.drain()
            if expect:
                self.check_not_written(st, vl * sew // 8, f"case {n}: FLUSHED store")
            await self.check_vrf_now(f"case {n} ({C.FMT_NAMES[fmt]} {R.NAMES[funct]} "
                                     f"{'W ' if widen else ''}{pattern})")
        # the trapping reduction alone over fresh old values: the restore
        for n, (fmt, funct, widen, pattern, en, lmul, vlk) in enumerate(self.case_list()):
            setup, flags, vl, sew = self.setup(rng, n + 100, fmt, funct, widen, pattern, lmul,
                                               vlk)
            if not flags & en:
                continue
            vs1 = DST if n % 3 == 0 else SEEDS
            frames = setup + [E.settrap(en),
                              E.reduction(funct, DST, vs1, SRC, fmt=fmt, widen=widen,
                                          htag=0x400 + n),
                              E.clrtrap(), E.settrap(0)]
            await self.send(frames)
            await self.drain()
            await self.check_vrf_now(f"restore case {n} ({C.FMT_NAMES[fmt]} "
                                     f"{R.NAMES[funct]} {pattern})")
        self.logger.info(f"{traps} trapping reductions")
