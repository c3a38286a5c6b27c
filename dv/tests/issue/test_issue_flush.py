"""Flush in the middle of a stream: nothing issued before the flush may write
or complete after it, the scoreboard restarts clean, and a stream issued
afterwards executes correctly. Registers written by flushed instructions
before the flush keep whatever they were written with, so the test only
compares registers that no flushed instruction targets."""

import cocotb
from cocotb.triggers import RisingEdge

import issue_ref as ref
from issue_harness import IssueHarness


@cocotb.test()
async def test_issue_flush(dut):
    h = IssueHarness(dut)
    await h.start()
    for r in range(16):
        await h.load_reg(r, h.rand_reg_value(32))
    vlmax = h.bpr * h.bw // 32
    # Flushed stream: writes v8..v15 only.
    for i in range(10):
        await h.issue(h.make(ref.MACC, ref.FMT_FP32, vd=8 + (i % 8), vs1=0, vs2=1, vl=vlmax))
    dut.flush_i.value = 1
    await RisingEdge(dut.clk)
    dut.flush_i.value = 0
    h.clear_writes()  # from here on, any write of a flushed instruction is an error
    flushed = len(h.issued)
    ncpl = sum(len(v) for v in h.cpls.values())
    for _ in range(20):
        await RisingEdge(dut.clk)
    late = sum(len(v) for v in h.cpls.values()) - ncpl
    assert late == 0, f"{late} completions after the flush"
    # Re-sync the model with whatever the flushed writes left in v8..v15.
    for s in range(8 * h.bpr, 16 * h.bpr):
        h.rf.slots[s] = await h.read_slot(s)
    h.issued, h.expect, h.cpls = [], {}, {}
    # The tag counter keeps counting: renumber expected tags from it.
    base = flushed
    for i in range(40):
        await h.issue(h.make(ref.MACC, ref.FMT_FP32, vd=2 + (i % 6), vs1=8 + (i % 3), vs2=1,
                             vl=vlmax))
    await h.drain()
    shifted = {}
    for idx, v in h.expect.items():
        shifted[idx + base] = v
    h.expect = shifted
    h.issued = [None] * base + h.issued
    await h.check()
