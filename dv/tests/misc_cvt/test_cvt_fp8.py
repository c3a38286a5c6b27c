"""FP8 conversions of the converter core (misc and convert pipe chapter, FP8
conversions and the core's f8_i port): every pair of E4M3 and E5M2 with
FP32, FP16 and BF16, both directions, every rounding mode, narrowing with
SAT 0 and 1, both slots, with the residue checks watched.

- Widening: every FP8 code of both formats to the three formats in every
  mode, each code in slot 0 and in slot 1, and alone in either slot.
- Narrowing: the boundary values of dv/env/ogv_cvt8_values.py (every FP8
  value and its neighbours in the source format, the halfway points, the
  largest finite values and just above them, the subnormal range and below
  the smallest subnormal, NaN payloads, signaling NaNs, infinities, zeros)
  in every mode and both SAT values, each value in slot 0 and in slot 1.
- Random: cfg.RANDOM_PER_PAIR conversions per FP8 pair (narrowing: per SAT
  value), random modes, active slots and bits above the elements, mixed in
  consecutive cycles with random conversions of the other pairs, whose f8_i
  carries en = 0 with random fmt and sat (ignored).
- Residue: in every cycle res_err_o and chk_err_o are zero unless an
  injection was taken; then per slot and direction an injection at the
  rounder's checker (block 7), taken by the next FP8 conversion of that
  slot: one res_err_o pulse with its output, one chk_err_o pulse a cycle
  later.

Expected values: the reference model (cvt_arith.cvt8 through fp8.py; round
to nearest cross-checked against ml-dtypes)."""

import random

import cocotb

import cvt_config as cfg
import cvt_ref as ref
from cvt_harness import CHK_RND, CvtHarness, CvtItem
from cvt_stream import CvtStream
from env import ogv_cvt8_values as CV8

P_BUBBLE = 0.03
SEED = 0x0C57_0F80
JUNK = 0x5A5A_C3C3_A5A5_3C3C


def _act(rng, p_single=0.1):
    r = rng.random()
    return 3 if r >= p_single else (1 if r < p_single / 2 else 2)


def _pack2(a, b, t, f8, junk):
    return ref.pack({0: a, 1: b}, t, junk, f8)


def widen_items():
    out = []
    for fmt8 in (0, 1):
        f8 = (1, fmt8, 0)
        codes = CV8.widen_sources(fmt8)
        for st, dt in ref.PAIRS8[:3]:
            for rm in range(5):
                for k, c in enumerate(codes):
                    partner = codes[(k + 101) % len(codes)]
                    out.append(CvtItem(st, dt, rm, 3, _pack2(c, partner, st, f8, JUNK),
                                       "every code", f8))
                # alone in either slot (the other inactive, its input a code)
                for k, c in enumerate(codes[::7]):
                    slot = k & 1
                    src = _pack2(c, c ^ 0x55, st, f8, JUNK) if slot == 0 else \
                        _pack2(c ^ 0x55, c, st, f8, JUNK)
                    out.append(CvtItem(st, dt, rm, 1 << slot, src, "alone", f8))
    return out


def narrow_items():
    out = []
    for fmt8 in (0, 1):
        for st, dt in ref.PAIRS8[3:]:
            vals = CV8.narrow_sources(st, fmt8)
            n = len(vals)
            for sat in (0, 1):
                f8 = (1, fmt8, sat)
                for rm in range(5):
                    for k in range(0, n, 2):
                        a, b = vals[k], vals[(k + 1) % n]
                        out.append(CvtItem(st, dt, rm, 3, _pack2(a, b, st, f8, JUNK),
                                           "boundary", f8))
                        out.append(CvtItem(st, dt, rm, 3, _pack2(b, a, st, f8, ~JUNK),
                                           "boundary", f8))
    return out


def random_items(per_pair, rng):
    """Random FP8 conversions, cfg-counted per label, mixed with random
    conversions of the other pairs (f8_i en = 0, random fmt and sat)."""
    other = CvtStream(salt=0xF8)
    left = {}
    for fmt8 in (0, 1):
        for st, dt in ref.PAIRS8:
            for sat in ((0,) if st == 0 else (0, 1)):
                left[(st, dt, fmt8, sat)] = per_pair
    out = []
    while left:
        if rng.random() < 0.25:
            it = other.item(*rng.choice(ref.PAIRS))
            f8 = (0, rng.getrandbits(1), rng.getrandbits(1))
            out.append(CvtItem(it.stype, it.dtype, it.rm, it.act, it.src, "other", f8))
            continue
        key = rng.choice(list(left))
        st, dt, fmt8, sat = key
        f8 = (1, fmt8, sat)
        if st == 0:
            a, b = rng.getrandbits(8), rng.getrandbits(8)
        else:
            pool = CV8.narrow_sources(st, fmt8) if rng.random() < 0.2 else None
            pick = (lambda: rng.choice(pool)) if pool else \
                (lambda: CV8.random_narrow_source(st, rng))
            a, b = pick(), pick()
        it = CvtItem(st, dt, rng.randrange(5), _act(rng), _pack2(a, b, st, f8,
                                                                   rng.getrandbits(64)),
                     "random", f8)
        out.append(it)
        left[key] -= it.nconv()
        if left[key] <= 0:
            del left[key]
    return out


@cocotb.test()
async def cvt_fp8(dut):
    rng = random.Random(SEED)
    h = CvtHarness(dut, residue=True)
    await h.start()
    for it in widen_items() + narrow_items():
        await h.step(it)
    await h.drain()
    for it in random_items(cfg.RANDOM_PER_PAIR, rng):
        if rng.random() < P_BUBBLE:
            await h.step(None)
        await h.step(it)
    await h.drain()
    # injections at the rounder's checker on FP8 conversions, per slot and
    # direction: a bubble and an unchecked slot before the checked one
    taken = len(h.taken)
    want = 0
    for fmt8 in (0, 1):
        for st, dt in ref.PAIRS8:
            for slot in (0, 1):
                f8 = (1, fmt8, rng.getrandbits(1) if st else 0)
                src = _pack2(rng.getrandbits(8) if st == 0 else
                             CV8.random_narrow_source(st, rng),
                             rng.getrandbits(8) if st == 0 else
                             CV8.random_narrow_source(st, rng), st, f8, JUNK)
                await h.step(None, inj=(CHK_RND, slot))
                await h.step(None)
                await h.step(CvtItem(st, dt, rng.randrange(5), 1 << (1 - slot), src,
                                     "other slot", f8))
                await h.step(CvtItem(st, dt, rng.randrange(5), 3, src, "injected", f8))
                await h.step(CvtItem(st, dt, rng.randrange(5), 3, src, "after", f8))
                want += 1
                for _ in range(h.lat + 3):
                    await h.step(None)
    await h.drain()
    extra = []
    if len(h.taken) - taken != want:
        extra.append(f"{len(h.taken) - taken} injections taken, {want} expected")
    cfg.finish(dut, "cvt_fp8", h.stats, extra)
