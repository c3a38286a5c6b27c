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
from div_harness import DivHarness, Gap
from div_stream import FMTS, StreamGen, mixed_op, special_op
from model import consts as C

# (division, square root) latency of the chapter's table
CHAPTER_LAT = cfg.CHAPTER_LAT
SPECIAL_LAT = cfg.SPECIAL_LAT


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
