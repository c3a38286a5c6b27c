"""Register-resident FP32 FMA kernel with eight independent accumulators
(LMUL 1, full VL) over 1,000 instructions: sustained FMAs per cycle from the first to the last beat
launch. The edge-inference configuration must reach at least 15 (the
specification's target; 16 is the peak). The harness allocates without a
completion-queue limit, so this measures issue and the pipes only."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness

NINS = 1000


@cocotb.test()
async def test_issue_kernel(dut):
    h = IssueHarness(dut)
    await h.start()
    for r in range(18):
        await h.load_reg(r, h.rand_reg_value(32))
    vlmax = h.bpr * h.bw // 32
    for i in range(NINS):
        await h.issue(h.make(ref.MACC, ref.FMT_FP32, vd=2 + (i % 8), vs1=0, vs2=1, vl=vlmax))
    await h.drain()
    cycles = h.launches[-1][0] - h.launches[0][0] + 1
    rate = NINS * vlmax / cycles
    dut._log.info(f"{NINS} instructions, {len(h.launches)} beats in {cycles} cycles: "
                  f"{rate:.2f} FMAs per cycle, {h.stalls} issue stall cycles")
    await h.check()
    if h.config == 0:
        assert rate >= 15.0, f"{rate:.2f} FMAs per cycle, target 15"
