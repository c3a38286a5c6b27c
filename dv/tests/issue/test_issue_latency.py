"""Dependent FMA launch distance through forwarding, for two kinds of chain:
accumulations into one register (each instruction reads the previous one's
result as its addend and overwrites it, so it issues only once its producer
has launched), and products alternating between two registers (each
instruction issues while its producer may still be queued). The
launch-to-launch distance of beat 0 of consecutive chain instructions must be
at most 6 cycles for FP32, FP16 and BF16 and at most 7 for FP64 (the
specification's latency targets; a 16-bit beat starts with its first pass).
Results are checked too."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness

TARGET = {ref.FMT_FP32: 6, ref.FMT_FP16: 6, ref.FMT_BF16: 6, ref.FMT_FP64: 7}
LINKS = 6


def chain(h, kind, fmt, vl):
    """The instructions of one chain."""
    if kind == "accumulate":
        return [h.make(ref.MACC, fmt, vd=2, vs1=4, vs2=6, vl=vl) for _ in range(LINKS)]
    return [h.make(ref.MUL, fmt, vd=3 if i % 2 == 0 else 2, vs1=2 if i % 2 == 0 else 3, vs2=4,
                   vl=vl) for i in range(LINKS)]


@cocotb.test()
async def test_issue_latency(dut):
    h = IssueHarness(dut)
    await h.start()
    worst = {}
    for kind in ("accumulate", "ping-pong"):
        for fmt in (ref.FMT_FP32, ref.FMT_FP64, ref.FMT_FP16, ref.FMT_BF16):
            w = ref.FMT_WIDTH[fmt]
            for r in (2, 3, 4, 6):
                await h.load_reg(r, h.rand_reg_value(w, fmt == ref.FMT_BF16))
            vlmax = h.bpr * h.bw // w
            first = len(h.launches)
            for ins in chain(h, kind, fmt, vlmax):
                await h.issue(ins)
            await h.drain()
            beat0 = [c for (c, _, s) in h.launches[first:] if s % h.bpr == 0]
            dist = [b - a for a, b in zip(beat0, beat0[1:])]
            dut._log.info(f"{kind} fmt {fmt}: dependent launch distances {dist}")
            assert len(dist) == LINKS - 1, f"{kind} fmt {fmt}: {len(beat0)} beat-0 launches"
            worst[(kind, fmt)] = max(dist)
    await h.check()
    for (kind, fmt), d in worst.items():
        assert d <= TARGET[fmt], f"{kind} fmt {fmt}: dependent distance {d} > {TARGET[fmt]}"
