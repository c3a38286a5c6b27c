"""Forwarding sources swept one cycle at a time: producer A writes v2,
producer B writes v3 k idle cycles later, consumer C reads both. C starts
when B's result can be forwarded, so A's result reaches C's operand stage
from a bus that moves one stage later per k (early or 16-bit half result,
final, delayed final, then the register file), in every format and with
single-beat and two-beat groups; results against the reference model."""

import cocotb
from cocotb.triggers import RisingEdge

import issue_ref as ref
from issue_harness import IssueHarness

GAPS = range(8)  # destinations v8 + k and v16 + k stay apart


@cocotb.test()
async def test_issue_fwd(dut):
    h = IssueHarness(dut)
    await h.start()
    for fmt in (ref.FMT_FP32, ref.FMT_FP64, ref.FMT_FP16, ref.FMT_BF16):
        w = ref.FMT_WIDTH[fmt]
        bf16 = fmt == ref.FMT_BF16
        for r in range(4, 8):
            await h.load_reg(r, h.rand_reg_value(w, bf16))
        for vl in (h.bw // w, 2 * h.bw // w):
            for k in GAPS:
                await h.issue(h.make(ref.MUL, fmt, vd=2, vs1=4, vs2=5, vl=vl))
                for _ in range(k):
                    await RisingEdge(dut.clk)
                await h.issue(h.make(ref.MUL, fmt, vd=3, vs1=6, vs2=7, vl=vl))
                await h.issue(h.make(ref.ADD, fmt, vd=8 + k, vs1=2, vs2=3, vl=vl))
                await h.issue(h.make(ref.MACC, fmt, vd=16 + k, vs1=8 + k, vs2=3, vl=vl))
                await h.drain()
    await h.check()
    dut._log.info(f"{len(h.issued)} instructions, {len(h.launches)} beats")
