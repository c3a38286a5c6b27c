"""Cross-check of the two independent references used by the lane tests.

The exact-arithmetic model (exact_fma.py) is compared with Berkeley SoftFloat
on biased random triples for FP64, FP32 and FP16 in every rounding mode and
sign variant, and for the widening forms (FP16 or BF16 a and b converted
exactly to FP32, an FP32 addend, one rounding to FP32). For BF16 the exact
model is compared with ml-dtypes in round-to-nearest-even, which bf16_fma()
does on every call, as widen_fma() compares the widening forms with numpy and
ml-dtypes. A disagreement
means one of the references is wrong and fails the run before any simulation.

Run alone: python model_selfcheck.py [triples per format]
"""

import random
import sys

import exact_fma as xf
import lane_ref as ref
from operand_gen import OperandGen, WideningGen

SEED = 20261218


def fp16_to_fp32_bits(h):
    """Exact FP16 to FP32 conversion, written from the encodings (NaN: canonical)."""
    f16, f32 = xf.FP16, xf.FP32
    if f16.is_nan(h):
        return None if f16.is_snan(h) else f32.qnan
    sign = f32.sign_bit if (h >> 15) & 1 else 0
    if f16.is_inf(h):
        return sign | f32.inf
    if f16.is_zero(h):
        return sign
    return sign | _encode_exact(f32, abs(f16.value(h)))


def bf16_to_fp32_bits(h):
    """Exact BF16 to FP32 conversion from the values (NaN: canonical)."""
    bf, f32 = xf.BF16, xf.FP32
    if bf.is_nan(h):
        return None if bf.is_snan(h) else f32.qnan
    sign = f32.sign_bit if (h >> 15) & 1 else 0
    if bf.is_inf(h):
        return sign | f32.inf
    if bf.is_zero(h):
        return sign
    return sign | _encode_exact(f32, abs(bf.value(h)))


def _encode_exact(fmt, mag):
    bits, flags = xf.round_to_format(fmt, mag, xf.RNE)
    assert flags == 0
    return bits


def check(n, seed=SEED, log=print):
    """Compare the references on n triples per format; returns the mismatch count."""
    rng = random.Random(seed)
    bad = 0
    for fmt, width in ((xf.FP64, 64), (xf.FP32, 32), (xf.FP16, 16)):
        gen = OperandGen(fmt, seed + width)
        for _ in range(n):
            a, b, c, _ = gen.triple()
            rm = rng.randrange(5)
            np_, na, nadd = rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.1
            want = ref.softfloat_fma(width, a, b, c, rm, np_, na, nadd)
            got = xf.fma(fmt, a, b, c, rm, np_, na, nadd)
            if want != got:
                bad += 1
                if bad <= 10:
                    log(
                        f"selfcheck {fmt.name} {ref.op_text(fmt.name, rm, np_, na, nadd)} "
                        f"a={a:x} b={b:x} c={c:x}: softfloat {want[0]:x}/{want[1]:02x} "
                        f"exact {got[0]:x}/{got[1]:02x}"
                    )
    widen = (
        ("W_FP16", xf.FP16, fp16_to_fp32_bits, seed + 1616),
        ("W_BF16", xf.BF16, bf16_to_fp32_bits, seed + 1632),
    )
    for label, src, convert, wseed in widen:
        gen = WideningGen(src, wseed)
        for _ in range(n):
            a, b, c, _ = gen.triple()
            rm = rng.randrange(5)
            np_, na, nadd = rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.1
            try:
                want = ref.element_fma(label, a, b, c, rm, np_, na, nadd)
            except ref.ModelError as err:
                bad += 1
                if bad <= 10:
                    log(f"selfcheck {err}")
                continue
            # a signaling NaN source: invalid once, the source becomes a quiet NaN
            snan = src.is_snan(a) or src.is_snan(b)
            conv = [xf.FP32.qnan if v is None else v for v in (convert(a), convert(b))]
            bits, flags = xf.fma(xf.FP32, conv[0], conv[1], c, rm, np_, na, nadd)
            got = (bits, flags | (xf.FLAG_NV if snan else 0))
            if want != got:
                bad += 1
                if bad <= 10:
                    log(
                        f"selfcheck {label} {ref.op_text(label, rm, np_, na, nadd)} "
                        f"a={a:x} b={b:x} c={c:x}: softfloat {want[0]:x}/{want[1]:02x} "
                        f"exact {got[0]:x}/{got[1]:02x}"
                    )
    gen = OperandGen(xf.BF16, seed + 1600)
    for _ in range(n):
        a, b, c, _ = gen.triple()
        np_, na, nadd = rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.1
        try:
            ref.bf16_fma(a, b, c, xf.RNE, np_, na, nadd)
        except ref.ModelError as err:
            bad += 1
            if bad <= 10:
                log(f"selfcheck {err}")
    log(f"selfcheck: {n} triples each of FP64, FP32, FP16, W_FP16, W_BF16 (vs SoftFloat), "
        f"BF16 RNE (vs ml-dtypes): {bad} mismatches")
    return bad


if __name__ == "__main__":
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 2000
    sys.exit(1 if check(count) else 0)
