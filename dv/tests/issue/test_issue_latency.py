"""Dependent FMA launch distance through forwarding: a chain of accumulations
into one register; the launch-to-launch distance of beat 0 of consecutive
chain instructions must be at most 6 cycles for FP32 and FP16 and at most 7
for FP64 (the specification's latency targets). Results are checked too."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness

TARGET = {ref.FMT_FP32: 6, ref.FMT_FP16: 6, ref.FMT_FP64: 7}


@cocotb.test()
async def test_issue_latency(dut):
    h = IssueHarness(dut)
    await h.start()
    worst = {}
    for fmt in (ref.FMT_FP32, ref.FMT_FP64, ref.FMT_FP16):
        w = ref.FMT_WIDTH[fmt]
        for r in (2, 4, 6):
            await h.load_reg(r, h.rand_reg_value(w))
        vlmax = h.bpr * h.bw // w
        first = len(h.launches)
        for _ in range(6):
            await h.issue(h.make(ref.MACC, fmt, vd=2, vs1=4, vs2=6, vl=vlmax))
        await h.drain()
        beat0 = [c for (c, _, s) in h.launches[first:] if s == 2 * h.bpr]
        dist = [b - a for a, b in zip(beat0, beat0[1:])]
        dut._log.info(f"fmt {fmt}: dependent launch distances {dist}")
        worst[fmt] = max(dist)
    await h.check()
    for fmt, d in worst.items():
        assert d <= TARGET[fmt], f"fmt {fmt}: dependent distance {d} > {TARGET[fmt]}"
