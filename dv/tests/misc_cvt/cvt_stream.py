"""Random conversion streams on fixed seeds: every conversion pair, every
rounding mode, mixed in consecutive cycles, with random active slots (also
act_i[1] where slot 1 is unused) and random bits above the elements."""

import random

import cvt_config as cfg
import cvt_ref as ref
from cvt_harness import CvtItem
from operand_gen import CvtOperandGen

P_SINGLE_SLOT = 0.1


class CvtStream:
    def __init__(self, salt=0):
        self.mix = random.Random(cfg.SEEDS["mix"] + salt)
        self.gen = CvtOperandGen(cfg.SEEDS["operands"] + salt)

    def item(self, stype, dtype, rm=None):
        mix = self.mix
        rm = mix.randrange(5) if rm is None else rm
        if ref.two_slots(stype, dtype):
            r = mix.random()
            act = 3 if r >= P_SINGLE_SLOT else (1 if r < P_SINGLE_SLOT / 2 else 2)
            elems = {s: self.gen.source(stype, dtype) for s in (0, 1)}
        else:
            # slot 1 is unused with a 64-bit type on either side: its result
            # and flags are zero whatever act_i[1] is (driven at random); slot
            # 0 is inactive now and then (zero result and flags)
            act = mix.getrandbits(1) << 1 | int(mix.random() >= P_SINGLE_SLOT / 2)
            elems = {0: self.gen.source(stype, dtype)}
        src = ref.pack(elems, stype, mix.getrandbits(64))
        return CvtItem(stype, dtype, rm, act, src)

    def items(self, per_pair):
        left = {p: per_pair for p in ref.PAIRS}
        out = []
        while left:
            p = self.mix.choice(list(left))
            it = self.item(*p)
            left[p] -= it.nconv()
            if left[p] <= 0:
                del left[p]
            out.append(it)
        return out
