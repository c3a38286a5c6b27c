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


# Special operands per format: zeros, infinity, quiet and signaling NaN.
SPECIALS = {
    C.FP64: [0, 0x8000000000000000, 0x7FF0000000000000, 0x7FF8000000000000, 0x7FF0000000000001],
    C.FP32: [0, 0x80000000, 0x7F800000, 0x7FC00000, 0x7F800001],
    C.FP16: [0, 0x8000, 0x7C00, 0x7E00, 0x7C01],
    C.BF16: [0, 0x8000, 0x7F80, 0x7FC0, 0x7F81],
}
ONE = {C.FP64: 0x3FF0000000000000, C.FP32: 0x3F800000, C.FP16: 0x3C00, C.BF16: 0x3F80}
NEG_ONE = {f: v | (1 << (ref.ELEM_W[f] - 1)) for f, v in ONE.items()}


def special_elem(fmt, sqrt, rng):
    """(x, y) of one special-case element."""
    s = rng.choice(SPECIALS[fmt])
    if sqrt:
        return (NEG_ONE[fmt] + 5 if rng.random() < 0.2 else s), 0
    if rng.random() < 0.3:
        return ONE[fmt] + 1, 0  # x / 0: DZ
    return (s, ONE[fmt] + 3) if rng.random() < 0.5 else (ONE[fmt] + 3, s)


def special_op(fmt, sqrt, rng):
    x0, y0 = special_elem(fmt, sqrt, rng)
    if fmt == C.FP64:
        return DivOp(fmt, sqrt, rng.randrange(5), 1, x0, y0, kind="special")
    x1, y1 = special_elem(fmt, sqrt, rng)
    act = rng.choice([3, 3, 1, 2, 0])
    return DivOp(fmt, sqrt, rng.randrange(5), act, ref.pack({0: x0, 1: x1}, fmt),
                 ref.pack({0: y0, 1: y1}, fmt), kind="special")


def mixed_op(fmt, sqrt, gen, rng):
    """A pair with one special half and one iterating half."""
    n = gen.normal_op(fmt, sqrt, act=3)
    h = rng.randrange(2)
    xs, ys = special_elem(fmt, sqrt, rng)
    xe = {k: ref.elem(n.x, fmt, k) for k in (0, 1)}
    ye = {k: ref.elem(n.y, fmt, k) for k in (0, 1)}
    xe[h], ye[h] = xs, ys
    return DivOp(fmt, sqrt, n.rm, 3, ref.pack(xe, fmt), ref.pack(ye, fmt), kind="mixed")
