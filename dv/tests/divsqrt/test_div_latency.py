"""Latency per format and operation, out_ready_i always high: normal operands
(the full recurrence) and special operands (zero, infinity, NaN, and x / 0:
the early exit). Prints the table; fails when a special-operand operation is
not faster than every normal one of its format and operation (the early exit
on special operands of the requirements)."""

import random

import cocotb

import div_config as cfg
import div_ref as ref
from div_harness import DivHarness, DivOp, Gap
from div_stream import FMTS, StreamGen
from model import consts as C
from model import fpexact as X

SPECIALS = {
    C.FP64: [0, 0x8000000000000000, 0x7FF0000000000000, 0x7FF8000000000000, 0x7FF0000000000001],
    C.FP32: [0, 0x80000000, 0x7F800000, 0x7FC00000, 0x7F800001],
    C.FP16: [0, 0x8000, 0x7C00, 0x7E00, 0x7C01],
    C.BF16: [0, 0x8000, 0x7F80, 0x7FC0, 0x7F81],
}
ONE = {C.FP64: 0x3FF0000000000000, C.FP32: 0x3F800000, C.FP16: 0x3C00, C.BF16: 0x3F80}


def special_op(fmt, sqrt, rng):
    s = rng.choice(SPECIALS[fmt])
    if sqrt:
        x, y = s, 0
    elif rng.random() < 0.3:
        x, y = ONE[fmt] + 1, 0  # x / 0: DZ
    else:
        x, y = (s, ONE[fmt] + 3) if rng.random() < 0.5 else (ONE[fmt] + 3, s)
    if fmt == C.FP64:
        return DivOp(fmt, sqrt, rng.randrange(5), 1, x, y, kind="special")
    # both halves special, or the other half inactive
    act = 3 if rng.random() < 0.5 else 1
    x2 = rng.choice(SPECIALS[fmt]) if sqrt else x
    return DivOp(fmt, sqrt, rng.randrange(5), act, ref.pack({0: x, 1: x2}, fmt),
                 ref.pack({0: y, 1: y}, fmt), kind="special")


@cocotb.test()
async def div_latency(dut):
    rng = random.Random(cfg.SEEDS["latency"])
    gen = StreamGen(salt=0x300)
    items = []
    for _ in range(40):
        for fmt in FMTS:
            for sqrt in (False, True):
                op = gen.op(fmt, sqrt, kind="normal")
                # normal operands only: redraw until both are finite, non-zero
                while any(_special(fmt, v, sqrt) for v in _elems(op)):
                    op = gen.op(fmt, sqrt, kind="normal")
                items += [op, Gap(2), special_op(fmt, sqrt, rng), Gap(2)]
    h = DivHarness(dut, p_ready=1.0)
    await h.start()
    await h.run(items)
    h.check_pulses()
    st = h.stats
    lines = [f"{'format.op':12} {'normal min':>10} {'max':>5} {'mean':>7} "
             f"{'special min':>11} {'max':>5}"]
    errors = []
    for lb in ref.LABELS:
        n = st.lat_by_kind.get((lb, "normal"))
        s = st.lat_by_kind.get((lb, "special"))
        if not n or not s:
            errors.append(f"{lb}: no latency measured")
            continue
        lines.append(f"{lb:12} {n[0]:10d} {n[1]:5d} {n[2] / n[3]:7.2f} {s[0]:11d} {s[1]:5d}")
        if s[1] >= n[0]:
            errors.append(f"{lb}: special operands take up to {s[1]} cycles, normal ones "
                          f"at least {n[0]}: no early exit")
    dut._log.info("latency in cycles (acceptance edge to out_valid_o):\n%s", "\n".join(lines))
    cfg.finish(dut, "div_latency", st, errors)


def _elems(op):
    vals = []
    for h in ref.halves(op.fmt):
        if (op.act >> h) & 1:
            vals.append(ref.elem(op.x, op.fmt, h))
            if not op.sqrt:
                vals.append(ref.elem(op.y, op.fmt, h))
    return vals


def _special(fmt, bits, sqrt):
    """Zero, subnormal, infinity, NaN, or a negative radicand."""
    eb, mb = X.GEOM[fmt]
    e = (bits >> mb) & ((1 << eb) - 1)
    negative = (bits >> (ref.ELEM_W[fmt] - 1)) & 1
    return e == 0 or e == (1 << eb) - 1 or (sqrt and negative)
