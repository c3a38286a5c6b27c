"""A flush in the cycle a writer requests its VRF write, writer kinds: an FMA
pipe's FP32 beats (MACC, LMUL 8) and FP16 two-pass beats (MUL, LMUL 4). For
each kind, a trap-first sweep (an older trapping instruction, the writer's
write cycles moved one cycle per case across the flush cycle) and a
writer-first sweep (the writer older, an NV-trapping FMA 0, 2, ... 20 cycles
behind it): every register compared with the reference model after each
case, every response in order (TRAP, FLUSHED, OK), and the write watch's
rules (dv/env/ogv_flush_wr_base.py)."""

import pyuvm

from env.ogv_flush_wr_base import OgvFlushWrBase


@pyuvm.test()
class TestFlushWrFma(OgvFlushWrBase):
    KINDS = ("fma32", "fma16")
