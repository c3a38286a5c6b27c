"""Reference (72,64) SECDED code, computed from the code's definition.

Data bit i has the 8-bit column COLS[i]: the 56 weight-3 values in ascending
order, then the 8 lowest weight-5 values in ascending order. Check bit j has
column 1 << j. Check bit j is the XOR of the data bits whose column has bit j.
"""

COLS = [v for v in range(256) if bin(v).count("1") == 3] + [
    v for v in range(256) if bin(v).count("1") == 5
][:8]
assert len(COLS) == 64 and len(set(COLS)) == 64


def encode(data: int) -> int:
    """Check bits of a 64-bit data word."""
    check = 0
    for i in range(64):
        if (data >> i) & 1:
            check ^= COLS[i]
    return check


def syndrome(data: int, check: int) -> int:
    return encode(data) ^ check
