"""Bit layouts of the packed records that the unit harnesses expose.

The field order and widths follow the record definitions of the shared
package (most significant field first); a harness port of the wrong width
fails the check in check_width(). Field values are plain integers.
"""

UOP_FIELDS = [
    ("tag", 5), ("seq", 16), ("host_tag", 16), ("suppress", 1), ("irq", 1),
    ("unit", 3), ("cls", 4), ("funct", 6), ("fmt", 2), ("stype", 3), ("dtype", 3),
    ("widen", 1), ("vscalar", 1), ("f8a", 1), ("f8b", 1), ("f8cvt", 1), ("sat", 1),
    ("rm", 3), ("trap_en", 5),
    ("vd", 5), ("vs1", 5), ("vs2", 5), ("rd_vd", 1), ("rd_vs1", 1), ("rd_vs2", 1),
    ("wr_vd", 1), ("scalar", 64), ("addr", 64), ("stride", 64),
    ("sew", 2), ("lmul", 2), ("vl", 12), ("src_beats", 6), ("dst_beats", 6),
    ("par_vd", 64), ("par_vs1", 64), ("par_vs2", 64),
    ("pre_status", 3), ("pre_cause", 4), ("pre_result", 64),
    ("nf", 3), ("fof", 1),
]

CPL_FIELDS = [
    ("tag", 5), ("flags", 5), ("trap", 1), ("mcheck", 1), ("cause", 4),
    ("elem", 16), ("result", 64),
]

BUSERR_FIELDS = [("host_tag", 16), ("seq", 16), ("cause", 4)]

VCFG_FIELDS = [("vl", 12), ("sew", 2), ("lmul", 2), ("rm", 3), ("trap_en", 5)]

RSP_FIELDS_LSB = [  # (name, lsb, width) of the 128-bit response word
    ("status", 0, 3), ("flags", 3, 5), ("cause", 8, 4), ("zero", 12, 4),
    ("htag", 16, 16), ("elem", 32, 16), ("seq", 48, 16), ("result", 64, 64),
]


def width(fields):
    return sum(w for _, w in fields)


def unpack(fields, value):
    out = {}
    pos = width(fields)
    for name, w in fields:
        pos -= w
        out[name] = (value >> pos) & ((1 << w) - 1)
    return out


def pack(fields, values):
    value = 0
    for name, w in fields:
        v = values.get(name, 0)
        assert 0 <= v < (1 << w), f"field {name}={v} does not fit {w} bits"
        value = (value << w) | v
    return value


def unpack_rsp(word):
    return {n: (word >> lsb) & ((1 << w) - 1) for n, lsb, w in RSP_FIELDS_LSB}


def check_width(handle, fields, name):
    n = len(handle)
    if n != width(fields):
        raise AssertionError(f"{name}: harness port has {n} bits, layout has {width(fields)}")
