"""FDOT4 stimulus of the FMA lane bench: operand packing and operand classes.

A lane input of the FDOT4 mode is two 32-bit halves; half h holds four FP8
bytes of a (a_i[32h+8k+7:32h+8k] is element k), four of b, and an FP32
addend c_i[32h+31:32h]; dot_i = {en, fmt_a, fmt_b}; op_i has FMT_FP32, the
rounding mode and no negation (FMA lane chapter, Four-way FP8 dot product).

Expected values come from fdot4_ref(a_bytes, b_bytes, c_bits, fmt_a, fmt_b,
rm) in dv/model/fp8.py: four FP8 bytes each, the FP32 addend's bits, the
formats (0 E4M3, 1 E5M2) and the rounding mode (0 RNE .. 4 RMM); it returns
(FP32 result bits, flags_t). That model is written from the programming
model by someone other than the lane's designer; this file only chooses
operands.
"""

import pathlib
import random
import struct
import sys

import ml_dtypes
import numpy as np

import lane_ref as ref

_DV = pathlib.Path(__file__).resolve().parents[2]
if str(_DV) not in sys.path:
    sys.path.insert(0, str(_DV))

try:
    from model.fp8 import fdot4_ref  # noqa: E402
    MODEL_ERROR = None
except ImportError as exc:  # the model is missing: every FDOT4 check fails
    fdot4_ref = None
    MODEL_ERROR = f"dv/model/fp8.py with fdot4_ref() is not available ({exc})"

E4M3, E5M2 = 0, 1
_NP8 = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}
FLT_MAX_BITS = 0x7F7FFFFF

# Operand bytes of interest per format (both signs are added).
SPECIAL_BYTES = {
    E4M3: [0x00, 0x01, 0x02, 0x07, 0x08, 0x09, 0x30, 0x38, 0x3F, 0x77, 0x78, 0x7D, 0x7E,
           0x7F],
    E5M2: [0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x3C, 0x3F, 0x77, 0x78, 0x7A, 0x7B, 0x7C,
           0x7D, 0x7E, 0x7F],
}


def fp8_value(byte, fmt):
    """The value of an FP8 byte as a Python float (NaN and infinities included)."""
    return float(np.array([byte], dtype=np.uint8).view(_NP8[fmt])[0])


def f32_bits(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def is_finite8(byte, fmt):
    v = fp8_value(byte, fmt)
    return v == v and abs(v) != float("inf")


class DotItem:
    """One FDOT4 lane input (both halves) and its expected result."""

    __slots__ = ("label", "rm", "a", "b", "c", "fmt_a", "fmt_b", "res", "flags", "note",
                 "stim", "op")

    def __init__(self, label, rm, a, b, c, note=""):
        if fdot4_ref is None:
            raise RuntimeError(MODEL_ERROR)
        self.label = label
        self.rm = rm
        self.a, self.b, self.c = a, b, c
        self.fmt_a, self.fmt_b = ref.DOT_FMT[label]
        self.op = ref.encode_op(ref.FMT_FP32, 0, rm, 0, 0, 0)
        res, flags = 0, []
        for h in range(2):
            ab = [(a >> (32 * h + 8 * k)) & 0xFF for k in range(4)]
            bb = [(b >> (32 * h + 8 * k)) & 0xFF for k in range(4)]
            r, f = fdot4_ref(ab, bb, (c >> (32 * h)) & 0xFFFFFFFF, self.fmt_a, self.fmt_b, rm)
            res |= (r & 0xFFFFFFFF) << (32 * h)
            flags.append(f)
        self.res, self.flags = res, flags
        self.note = note
        self.stim = self.pack()

    def pack(self):
        """Stimulus word of ogv_fma_lane_tb with in_valid set."""
        from lane_harness import STIM_A_LSB, STIM_B_LSB, STIM_C_LSB, STIM_DOT_LSB, STIM_OP_LSB
        return (1 | (self.op << STIM_OP_LSB) | (self.a << STIM_A_LSB) | (self.b << STIM_B_LSB)
                | (self.c << STIM_C_LSB)
                | (ref.encode_dot(self.fmt_a, self.fmt_b) << STIM_DOT_LSB))

    def text(self):
        return (f"{self.label} {ref.RM_NAMES[self.rm]} fdot4 a=0x{self.a:016x} "
                f"b=0x{self.b:016x} c=0x{self.c:016x}" + (f" [{self.note}]" if self.note else ""))


def pack_halves(lo, hi):
    """Lane words from two (a_bytes, b_bytes, c_bits) halves."""
    words = []
    for k in range(2):
        w = 0
        for h, half in enumerate((lo, hi)):
            for i, byte in enumerate(half[k]):
                w |= (byte & 0xFF) << (32 * h + 8 * i)
        words.append(w)
    c = (lo[2] & 0xFFFFFFFF) | ((hi[2] & 0xFFFFFFFF) << 32)
    return words[0], words[1], c


class DotGen:
    """Operand classes of one format pair; each method returns one half."""

    def __init__(self, label, seed):
        self.label = label
        self.fa, self.fb = ref.DOT_FMT[label]
        self.rng = random.Random(seed)

    # -- helpers ------------------------------------------------------------
    def _byte(self, fmt, finite=True, nonzero=False):
        r = self.rng
        while True:
            x = r.randrange(256)
            if finite and not is_finite8(x, fmt):
                continue
            if nonzero and (x & 0x7F) == 0:
                continue
            return x

    def _special(self, fmt):
        return self.rng.choice(SPECIAL_BYTES[fmt]) | (0x80 if self.rng.random() < 0.5 else 0)

    def _c_near(self, lo_exp, hi_exp):
        """A random FP32 addend with a biased exponent in [lo_exp, hi_exp]."""
        r = self.rng
        e = r.randint(lo_exp, hi_exp)
        return (r.getrandbits(1) << 31) | (e << 23) | r.getrandbits(23)

    def _c_any(self):
        r = self.rng
        pick = r.random()
        if pick < 0.05:
            return r.choice([0, 0x80000000])
        if pick < 0.10:
            return r.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, FLT_MAX_BITS,
                             FLT_MAX_BITS | 0x80000000, 1, 0x80000001, 0x007FFFFF])
        if pick < 0.75:
            return self._c_near(127 - 40, 127 + 40)
        return r.getrandbits(32)

    # -- classes --------------------------------------------------------------
    def pair_sweep(self, xa, xb, pos):
        """Operand pair (xa, xb) at product position pos, the other products normal."""
        a = [self._byte(self.fa) for _ in range(4)]
        b = [self._byte(self.fb) for _ in range(4)]
        if self.rng.random() < 0.5:
            for k in range(4):
                if k != pos:
                    a[k] = 0x00
        a[pos], b[pos] = xa, xb
        return a, b, self._c_any()

    def specials(self):
        """Subnormal, NaN, infinity and zero products beside normal ones."""
        a = [self._byte(self.fa) for _ in range(4)]
        b = [self._byte(self.fb) for _ in range(4)]
        for _ in range(self.rng.randint(1, 3)):
            k = self.rng.randrange(4)
            a[k] = self._special(self.fa)
            b[k] = self._special(self.fb)
        c = self._c_any()
        return a, b, c

    def cancellation(self):
        """Products that cancel exactly or to a few bits; an addend that cancels."""
        r = self.rng
        a = [self._byte(self.fa, nonzero=True) for _ in range(4)]
        b = [self._byte(self.fb, nonzero=True) for _ in range(4)]
        # product 1 is minus product 0, product 3 minus product 2 (or tiny)
        a[1], b[1] = a[0] ^ 0x80, b[0]
        if r.random() < 0.5:
            a[3], b[3] = a[2] ^ 0x80, b[2]
        kind = r.random()
        if kind < 0.3:
            c = r.choice([0, 0x80000000])
        elif kind < 0.55:
            # a tiny addend (the alignment clamp), or a subnormal one
            c = r.choice([self._c_near(1, 40), r.getrandbits(23), r.getrandbits(23) | 1 << 31])
        elif kind < 0.8:
            # the addend cancels product 2 exactly (a product of FP8 values is exact in FP32)
            p = fp8_value(a[2], self.fa) * fp8_value(b[2], self.fb)
            c = f32_bits(-p)
        else:
            c = self._c_near(127 - 40, 127 + 10)
        return a, b, c

    def near_limits(self):
        """Results near FP32 overflow (large addend) and underflow (tiny addend)."""
        r = self.rng
        a = [self._byte(self.fa) for _ in range(4)]
        b = [self._byte(self.fb) for _ in range(4)]
        if r.random() < 0.5:
            c = r.choice([FLT_MAX_BITS, FLT_MAX_BITS - r.randrange(4),
                          0x7F000000 | r.getrandbits(23)])
            c |= r.getrandbits(1) << 31
            # the largest products, of either sign
            top_a = 0x7E if self.fa == E4M3 else 0x7B
            top_b = 0x7E if self.fb == E4M3 else 0x7B
            for k in range(4):
                if r.random() < 0.6:
                    a[k] = top_a | (r.getrandbits(1) << 7)
                    b[k] = top_b
        else:
            c = r.getrandbits(23) | (r.getrandbits(1) << 31)
            if r.random() < 0.5:
                a = [0x00] * 4
        return a, b, c

    def random_half(self):
        a = [self.rng.getrandbits(8) for _ in range(4)]
        b = [self.rng.getrandbits(8) for _ in range(4)]
        return a, b, self._c_any()


def pair_grid(stride, offset=0):
    """Every (a byte, b byte) pair when stride is 1, else a strided subset."""
    return [(xa, xb) for xa in range(256) for xb in range(256)
            if (xa * 256 + xb + offset) % stride == 0]
