"""The (72,64) SECDED code of the register file, written from the common
cells chapter (SECDED (72,64)): an odd-weight-column (Hsiao) code; data bit i
has an 8-bit column, bits 0 to 55 the 56 weight-3 values in ascending order,
bits 56 to 63 the 8 lowest weight-5 values in ascending order; check bit j
has column 1 << j and is the XOR of the data bits whose column has bit j set.

A stored word is 72 bits: data in bits 63..0, check bits in 71..64 (register
file chapter, Organisation)."""

DATA_W = 64
CHECK_LSB = 64


def _columns():
    w3 = [v for v in range(256) if bin(v).count("1") == 3]
    w5 = [v for v in range(256) if bin(v).count("1") == 5]
    return w3[:56] + w5[:8]


COLUMNS = _columns()


def check_bits(data):
    c = 0
    for i in range(DATA_W):
        if data >> i & 1:
            c ^= COLUMNS[i]
    return c


def encode(data):
    """72-bit stored word of a 64-bit data word."""
    data &= (1 << DATA_W) - 1
    return data | (check_bits(data) << CHECK_LSB)


def decode(word):
    """(data, kind) of a stored word: kind 'clean', 'ce' (corrected; data is
    the corrected word) or 'ue' (uncorrectable; data passed as stored)."""
    data = word & ((1 << DATA_W) - 1)
    syn = check_bits(data) ^ ((word >> CHECK_LSB) & 0xFF)
    if syn == 0:
        return data, "clean"
    if syn in COLUMNS:
        return data ^ (1 << COLUMNS.index(syn)), "ce"
    if bin(syn).count("1") == 1:
        return data, "ce"
    return data, "ue"


def is_clean(word):
    return decode(word)[1] == "clean"
