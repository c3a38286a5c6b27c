"""Random operation streams of the divide lane on named seeds."""

import random

import div_config as cfg
import div_ref as ref
from div_harness import DivOp, Gap
from model import consts as C
from model import fpexact as X
from operand_gen import make_gen

FMTS = (C.FP64, C.FP32, C.FP16, C.BF16)
P_SINGLE_HALF = 0.1
P_GAP = 0.05


class StreamGen:
    """Operations with a random format/operation mix, rounding mode, active
    halves and ignored bits, and occasional idle gaps."""

    def __init__(self, salt=0):
        self.mix = random.Random(cfg.SEEDS["mix"] + salt)
        self.gens = {f: make_gen(f, cfg.SEEDS[ref.FMT_NAMES[f]] + salt) for f in FMTS}

    def op(self, fmt, sqrt, rm=None, kind="random"):
        g, mix = self.gens[fmt], self.mix
        rm = mix.randrange(5) if rm is None else rm
        if fmt == C.FP64:
            x, y = (g.sqrt_operand(), mix.getrandbits(64)) if sqrt else g.div_pair()
            # act_i[1] is ignored for FP64 (chapter): driven at random
            return DivOp(fmt, sqrt, rm, 1 | (mix.getrandbits(1) << 1), x, y, kind=kind)
        r = mix.random()
        act = 3 if r >= P_SINGLE_HALF else (1 if r < P_SINGLE_HALF / 2 else 2)
        xe, ye = {}, {}
        for h in (0, 1):
            if sqrt:
                xe[h], ye[h] = g.sqrt_operand(), mix.getrandbits(ref.ELEM_W[fmt])
            else:
                xe[h], ye[h] = g.div_pair()
        junk_x, junk_y = mix.getrandbits(64), mix.getrandbits(64)
        if ref.ELEM_W[fmt] == 32:  # inactive halves still carry random bits
            junk_x = junk_y = 0
        x = ref.pack(xe, fmt, junk_x)
        y = ref.pack(ye, fmt, junk_y)
        return DivOp(fmt, sqrt, rm, act, x, y, kind=kind)

    def normal_op(self, fmt, sqrt, act=None, kind="normal"):
        """An operation whose active elements all iterate: finite non-zero
        normal operands (radicands positive)."""
        while True:
            op = self.op(fmt, sqrt, kind=kind)
            if act is not None and fmt != C.FP64 and op.act != act:
                continue
            if all(not is_special(fmt, v, sqrt) for v in op_elems(op)):
                return op

    def stream(self, elems_per_label):
        """Items until every format and operation has elems_per_label elements."""
        left = {(f, s): elems_per_label for f in FMTS for s in (False, True)}
        items = []
        while any(v > 0 for v in left.values()):
            keys = [k for k, v in left.items() if v > 0]
            fmt, sqrt = self.mix.choice(keys)
            op = self.op(fmt, sqrt)
            left[(fmt, sqrt)] -= op.nelems()
            items.append(op)
            if self.mix.random() < P_GAP:
                items.append(Gap(self.mix.randint(1, 4)))
        return items


def op_elems(op):
    """Active operand elements of an operation."""
    vals = []
    for h in ref.halves(op.fmt):
        if (op.act >> h) & 1:
            vals.append(ref.elem(op.x, op.fmt, h))
            if not op.sqrt:
                vals.append(ref.elem(op.y, op.fmt, h))
    return vals


def is_special(fmt, bits, sqrt):
    """Zero, subnormal, infinity, NaN, or a negative radicand."""
    eb, mb = X.GEOM[fmt]
    e = (bits >> mb) & ((1 << eb) - 1)
    negative = (bits >> (ref.ELEM_W[fmt] - 1)) & 1
    return e == 0 or e == (1 << eb) - 1 or bool(sqrt and negative)
