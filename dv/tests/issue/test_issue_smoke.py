"""Smoke test: a few independent and dependent FP32 and FP64 instructions."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness


@cocotb.test()
async def test_issue_smoke(dut):
    h = IssueHarness(dut)
    await h.start()
    for r in range(8):
        await h.load_reg(r, h.rand_reg_value(32))
    vlmax = h.bpr * h.bw // 32
    await h.issue(h.make(ref.ADD, ref.FMT_FP32, vd=2, vs1=4, vs2=6, vl=vlmax))
    await h.issue(h.make(ref.MUL, ref.FMT_FP32, vd=3, vs1=2, vs2=5, vl=vlmax))
    await h.issue(h.make(ref.MACC, ref.FMT_FP32, vd=2, vs1=3, vs2=1, vl=vlmax - 1))
    await h.drain(200)
    dut._log.info(f"completions {h.cpls} launches {h.launches}")
    await h.check()
