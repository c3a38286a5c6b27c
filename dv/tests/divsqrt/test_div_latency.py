"""Latency per format and operation, out_ready_i always high, against the
divide and square root chapter (lane core, handshake and latency): an
operation accepted in cycle 0 raises out_valid_o in cycle L, with L =
iterations + 4 when an element iterates (FP64 32 / 29, FP32 18 / 14, FP16
11 / 8, BF16 10 / 6 for division / square root) and L = 4 when every active
element is a special case (zero, infinity, NaN, x / 0, a negative radicand)
or no half is active; a pair with one special and one iterating half takes
the iterating latency. Prints the measured table."""

import random

import cocotb

import div_config as cfg
import div_ref as ref
from div_harness import DivHarness, DivOp, Gap
from div_stream import FMTS, StreamGen
from model import consts as C

# (division, square root) latency of the chapter's table
CHAPTER_LAT = cfg.CHAPTER_LAT
SPECIAL_LAT = cfg.SPECIAL_LAT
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


@cocotb.test()
async def div_latency(dut):
    rng = random.Random(cfg.SEEDS["latency"])
    gen = StreamGen(salt=0x300)
    items = []
    for _ in range(30):
        for fmt in FMTS:
            for sqrt in (False, True):
                items += [gen.normal_op(fmt, sqrt), Gap(2), special_op(fmt, sqrt, rng), Gap(1)]
                if fmt != C.FP64:
                    items += [mixed_op(fmt, sqrt, gen, rng)]
    h = DivHarness(dut, p_ready=1.0)
    await h.start()
    await h.run(items)
    h.check_pulses()
    st = h.stats
    lines = [f"{'format.op':12} {'chapter':>7} {'normal min':>10} {'max':>4} {'mixed min':>9} "
             f"{'max':>4} {'special min':>11} {'max':>4}"]
    errors = []
    for fmt in FMTS:
        for sqrt in (False, True):
            lb = ref.label(fmt, sqrt)
            want = CHAPTER_LAT[fmt][int(sqrt)]
            row = f"{lb:12} {want:7d}"
            for kind, exp in (("normal", want), ("mixed", want), ("special", SPECIAL_LAT)):
                s = st.lat_by_kind.get((lb, kind))
                if s is None:
                    if not (kind == "mixed" and fmt == C.FP64):
                        errors.append(f"{lb} {kind}: no latency measured")
                    row += f" {'-':>10} {'-':>4}" if kind != "special" else f" {'-':>11} {'-':>4}"
                    continue
                row += (f" {s[0]:10d} {s[1]:4d}" if kind == "normal" else
                        f" {s[0]:9d} {s[1]:4d}" if kind == "mixed" else f" {s[0]:11d} {s[1]:4d}")
                if s[0] != exp or s[1] != exp:
                    errors.append(f"{lb} {kind}: latency {s[0]}..{s[1]} cycles, chapter {exp}")
            lines.append(row)
    dut._log.info("latency in cycles (acceptance cycle 0 to out_valid_o):\n%s",
                  "\n".join(lines))
    cfg.finish(dut, "div_latency", st, errors)
