"""Reader of the directed converter case tables (dv/tests/cases/misc_cvt/*.txt).

Line syntax (comments start with '#'):

    <stype> <dtype> <rm> <src>

stype   FP64, FP32, FP16, BF16, I32, U32, I64 or U64
dtype   the same names, a comma-separated list of them, FP (every FP type,
        stype included) or INT (every integer type)
rm      RNE, RTZ, RDN, RUP, RMM, or * for all five
src     comma-separated source elements in hexadecimal (two's complement for
        the signed types). When both types are 16- or 32-bit types, each
        element is run in slot 0 with a companion (the source type's 1.5,
        or 3 for an integer) in slot 1, in slot 1 with the companion in slot
        0, and alone in slot 0 (slot 1 inactive, its input the companion).
        Bits above the elements carry a fixed junk pattern.
"""

import pathlib

import cvt_ref as ref
from cvt_harness import CvtItem
from model import consts as C
from model import cvt_arith as V

NAMES = {n: i for i, n in enumerate(ref.TYPE_NAMES)}
COMPANION = {C.T_FP32: 0x3FC00000, C.T_FP16: 0x3E00, C.T_BF16: 0x3FC0, C.T_I32: 3,
             C.T_U32: 3}
JUNK = 0x5A5A_C3C3_A5A5_3C3C


class CaseError(Exception):
    pass


def _dtypes(field, stype, where):
    if field == "FP":
        return [C.T_FP64, C.T_FP32, C.T_FP16, C.T_BF16]
    if field == "INT":
        return [C.T_I32, C.T_U32, C.T_I64, C.T_U64]
    out = []
    for n in field.split(","):
        if n not in NAMES:
            raise CaseError(f"{where}: unknown type {n}")
        out.append(NAMES[n])
    return out


def parse_line(line, where):
    text = line.split("#", 1)[0].strip()
    if not text:
        return []
    f = text.split()
    if len(f) != 4:
        raise CaseError(f"{where}: expected 4 fields, got {len(f)}")
    if f[0] not in NAMES:
        raise CaseError(f"{where}: unknown type {f[0]}")
    stype = NAMES[f[0]]
    dtypes = _dtypes(f[1], stype, where)
    rms = range(5) if f[2] == "*" else [C.RM_NAMES.index(f[2])]
    vals = [int(v, 16) for v in f[3].split(",")]
    w = ref.WIDTH[stype]
    if any(v >> w for v in vals):
        raise CaseError(f"{where}: element wider than {w} bits")
    items = []
    for dtype in dtypes:
        if not V.is_conversion(stype, dtype):
            raise CaseError(f"{where}: {f[0]} to {ref.TYPE_NAMES[dtype]} is not a conversion")
        for v in vals:
            if ref.two_slots(stype, dtype):
                c = COMPANION[stype]
                words = [(3, ref.pack({0: v, 1: c}, stype, JUNK)),
                         (3, ref.pack({0: c, 1: v}, stype, JUNK)),
                         (1, ref.pack({0: v, 1: c}, stype, JUNK))]
            else:
                words = [(1, ref.pack({0: v}, stype, JUNK))]
            for rm in rms:
                for act, src in words:
                    items.append(CvtItem(stype, dtype, rm, act, src, note=where))
    return items


def load_dir(path):
    files = sorted(pathlib.Path(path).glob("*.txt"))
    if not files:
        raise CaseError(f"no case tables in {path}")
    items = []
    for f in files:
        for n, line in enumerate(f.read_text().splitlines(), 1):
            items.extend(parse_line(line, f"{f.name}:{n}"))
    return items
