"""Reader of the directed divide lane case tables (dv/tests/cases/divsqrt/*.txt).

Line syntax (comments start with '#'):

    <format> <rm> <op> <x> <y>

format  FP64, FP32, FP16 or BF16
rm      RNE, RTZ, RDN, RUP, RMM, or * for all five
op      div (x / y) or sqrt (sqrt(x); y must be '-': the y input then carries
        a signaling NaN, which the lane must ignore)
x y     element bits in hexadecimal, or comma-separated lists of them: the
        line then stands for every (x, y) pair of the two lists (the cross
        product). For the 32-bit formats HI:LO gives both
        halves explicitly (both active). A single element is run three times:
        in half 0 with a fixed companion in half 1, in half 1 with the
        companion in half 0, and in half 0 with half 1 inactive (its inputs
        then carry the companion, which must not show in the result).
"""

import pathlib

import div_ref as ref
from div_harness import DivOp
from model import consts as C

FMTS = {n: i for i, n in enumerate(ref.FMT_NAMES)}
# Companion of a single element: 1.5 / 1.25 (inexact, iterates to the end)
# and sqrt(2.25) = 1.5 (exact).
COMPANION = {
    (C.FP32, False): (0x3FC00000, 0x3FA00000), (C.FP32, True): (0x40100000, None),
    (C.FP16, False): (0x3E00, 0x3D00), (C.FP16, True): (0x4080, None),
    (C.BF16, False): (0x3FC0, 0x3FA0), (C.BF16, True): (0x4010, None),
}
IGNORED_Y = {C.FP64: 0x7FF0000000000001, C.FP32: 0x7F800001, C.FP16: 0x7C01, C.BF16: 0x7F81}
# Bits above a 16-bit element in its half, which the lane must ignore.
JUNK16 = 0xA5A5


class CaseError(Exception):
    pass


def _vals(field, width, where):
    vals = [int(p, 16) for p in field.split(":")]
    if any(v >> width for v in vals):
        raise CaseError(f"{where}: operand {field} wider than {width} bits")
    return vals


def _word(fmt, elems):
    """Word of {half: element}; the upper bits of 16-bit halves carry junk."""
    junk = (JUNK16 << 16 | JUNK16 << 48) if ref.ELEM_W[fmt] == 16 else 0
    return ref.pack(elems, fmt, junk)


def parse_line(line, where):
    text = line.split("#", 1)[0].strip()
    if not text:
        return []
    f = text.split()
    if len(f) != 5:
        raise CaseError(f"{where}: expected 5 fields, got {len(f)}")
    fmt_f, rm_f, op_f, x_l, y_l = f
    ops = []
    for x_f in x_l.split(","):
        for y_f in y_l.split(","):
            ops += _parse_pair(fmt_f, rm_f, op_f, x_f, y_f, where)
    return ops


def _parse_pair(fmt_f, rm_f, op_f, x_f, y_f, where):
    if fmt_f not in FMTS:
        raise CaseError(f"{where}: unknown format {fmt_f}")
    fmt = FMTS[fmt_f]
    if op_f not in ref.OPS:
        raise CaseError(f"{where}: unknown operation {op_f}")
    sqrt = op_f == "sqrt"
    rms = range(5) if rm_f == "*" else [ref.RM_NAMES.index(rm_f)]
    width = ref.ELEM_W[fmt]
    xs = _vals(x_f, width, where)
    if sqrt:
        if y_f != "-":
            raise CaseError(f"{where}: y must be '-' for sqrt")
        ys = [IGNORED_Y[fmt]] * len(xs)
    else:
        ys = _vals(y_f, width, where)
    if len(xs) != len(ys) or len(xs) > 2 or (len(xs) == 2 and fmt == C.FP64):
        raise CaseError(f"{where}: operand element counts disagree")
    words = []  # (act, x word, y word)
    if fmt == C.FP64:
        words.append((1, xs[0], ys[0]))
    elif len(xs) == 2:
        words.append((3, _word(fmt, {1: xs[0], 0: xs[1]}), _word(fmt, {1: ys[0], 0: ys[1]})))
    else:
        cx, cy = COMPANION[(fmt, sqrt)]
        cy = IGNORED_Y[fmt] if cy is None else cy
        for slot in (0, 1):
            other = 1 - slot
            words.append((3, _word(fmt, {slot: xs[0], other: cx}),
                          _word(fmt, {slot: ys[0], other: cy})))
        words.append((1, _word(fmt, {0: xs[0], 1: cx}), _word(fmt, {0: ys[0], 1: cy})))
    ops = []
    for rm in rms:
        for act, xw, yw in words:
            ops.append(DivOp(fmt, sqrt, rm, act, xw, yw, note=where, kind="directed"))
    return ops


def load_dir(path):
    files = sorted(pathlib.Path(path).glob("*.txt"))
    if not files:
        raise CaseError(f"no case tables in {path}")
    ops = []
    for f in files:
        for n, line in enumerate(f.read_text().splitlines(), 1):
            ops.extend(parse_line(line, f"{f.name}:{n}"))
    return ops
