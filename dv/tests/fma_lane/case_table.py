"""Reader of the directed lane case tables (dv/tests/cases/fma_lane/*.txt).

Line syntax (comments start with '#'):

    <format> <rm> <kind> <a> <b> <c>

format  FP64, FP32, FP16, BF16, W_FP16 (FP16 sources, FP32 result) or W_BF16
rm      RNE, RTZ, RDN, RUP, RMM, or * for all five
kind    fma  a*b + c      fms  a*b - c      nfma  -(a*b) + c    nfms  -(a*b) - c
        mul  a*b          nmul -(a*b)       or * for the four fused kinds
a b c   element bits in hexadecimal (W_FP16, W_BF16: a and b 16-bit, c an
        FP32 addend, 8 hex digits). For the two-element formats, HI:LO gives
        both elements of the lane word explicitly. A single element is run
        twice: in the low element with a fixed companion triple in the high
        element, and in the high element with the companion in the low one.
        c may be '-' for mul and nmul: the addend input then carries a
        signaling NaN, which the lane must ignore.
"""

import pathlib

import lane_ref as ref

KINDS = {
    "fma": (False, False, False),
    "fms": (False, True, False),
    "nfma": (True, False, False),
    "nfms": (True, True, False),
    "mul": (False, False, True),
    "nmul": (True, False, True),
}
FUSED = ("fma", "fms", "nfma", "nfms")

# Companion triple per format label: 1.5 * 2.5 + 0.25 = 4.0, exact in all
# formats, so a fault that leaks one element into the other shows up (the
# widening addend is the FP32 0.25).
COMPANION = {
    "FP32": (0x3FC00000, 0x40200000, 0x3E800000),
    "FP16": (0x3E00, 0x4100, 0x3400),
    "BF16": (0x3FC0, 0x4020, 0x3E80),
    "W_FP16": (0x3E00, 0x4100, 0x3E800000),
    "W_BF16": (0x3FC0, 0x4020, 0x3E800000),
}
# Signaling NaN placed on the ignored addend of mul and nmul.
IGNORED_ADDEND = {64: 0x7FF0000000000001, 32: 0x7F800001, 16: 0x7C01}
BF16_IGNORED_ADDEND = 0x7F81


class CaseError(Exception):
    """Malformed line in a case table."""


def _ignored_addend(label):
    if label == "BF16":
        return BF16_IGNORED_ADDEND
    return IGNORED_ADDEND[ref.LABEL_ADD[label].width]


def _elements(field, label, width):
    if field == "-":
        return None
    parts = field.split(":")
    vals = [int(p, 16) for p in parts]
    if any(v >> width for v in vals):
        raise CaseError(f"operand {field} wider than {width} bits")
    if len(vals) == 2 and label == "FP64":
        raise CaseError("HI:LO operand for FP64")
    return vals


def parse_line(line, where):
    """Return a list of (label, rm, neg_prod, neg_add, no_add, a, b, c, note)."""
    text = line.split("#", 1)[0].strip()
    if not text:
        return []
    fields = text.split()
    if len(fields) != 6:
        raise CaseError(f"{where}: expected 6 fields, got {len(fields)}")
    label, rm_f, kind_f, a_f, b_f, c_f = fields
    if label not in ref.LABELS:
        raise CaseError(f"{where}: unknown format {label}")
    rms = range(5) if rm_f == "*" else [ref.RM_NAMES.index(rm_f)]
    kinds = FUSED if kind_f == "*" else [kind_f]
    for k in kinds:
        if k not in KINDS:
            raise CaseError(f"{where}: unknown kind {k}")
    width = ref.LABEL_SRC[label].width
    a, b = (_elements(f, label, width) for f in (a_f, b_f))
    c = _elements(c_f, label, ref.LABEL_ADD[label].width)
    if a is None or b is None:
        raise CaseError(f"{where}: a and b are required")
    out = []
    for kind in kinds:
        neg_prod, neg_add, no_add = KINDS[kind]
        if c is None and not no_add:
            raise CaseError(f"{where}: c '-' only for mul and nmul")
        cc = c if c is not None else [_ignored_addend(label)] * len(a)
        if len({len(a), len(b), len(cc)}) != 1:
            raise CaseError(f"{where}: operands disagree in element count")
        spos = ref.SRC_POS[label]
        poss = (spos, spos, ref.C_POS[label])
        if len(spos) == 1 or len(a) == 2:
            words = [[ref.pack_elems(v, p) for v, p in zip((a, b, cc), poss)]]
        else:
            comp = COMPANION[label]
            words = []
            for slot in (0, 1):
                w = []
                for mine, other, pos in zip((a[0], b[0], cc[0]), comp, poss):
                    pair = [other, other]
                    pair[slot] = mine
                    w.append(ref.pack_elems(pair, pos))
                words.append(w)
        for rm in rms:
            for aw, bw, cw in words:
                out.append((label, rm, neg_prod, neg_add, no_add, aw, bw, cw, where))
    return out


def load_dir(path):
    """All cases of every *.txt table in path, in file and line order."""
    cases = []
    files = sorted(pathlib.Path(path).glob("*.txt"))
    if not files:
        raise CaseError(f"no case tables in {path}")
    for f in files:
        for n, line in enumerate(f.read_text().splitlines(), 1):
            cases.extend(parse_line(line, f"{f.name}:{n}"))
    return cases
