"""Reset under traffic: a random stream with instructions in every stage is cut
by a reset of a few cycles. From the first reset edge on, nothing of the old
stream may write or complete; the scoreboard, queues and sequencers restart
clean and a stream issued after the reset executes correctly. Beats written
before the reset keep what they were written with, so the model is re-synced
from the register file."""

import cocotb
from cocotb.triggers import RisingEdge

import issue_ref as ref
from issue_harness import IssueHarness


async def stream(h, n, regs):
    rng = h.rng
    for _ in range(n):
        fmt = rng.choice([ref.FMT_FP32, ref.FMT_FP16])
        w = ref.FMT_WIDTH[fmt]
        vlmax = h.bpr * h.bw // w
        vd, vs1, vs2 = rng.choice(regs), rng.choice(regs), rng.choice(regs)
        await h.issue(h.make(rng.choice([ref.MACC, ref.MUL, ref.ADD, ref.NMSUB]), fmt, vd=vd,
                             vs1=vs1, vs2=vs2, vl=rng.choice([vlmax, rng.randint(1, vlmax)])))


@cocotb.test()
async def test_issue_reset(dut):
    h = IssueHarness(dut)
    await h.start()
    for r in range(16):
        await h.load_reg(r, h.rand_reg_value(32))
    await stream(h, 25, list(range(8)))
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk)
    ncpl = sum(len(v) for v in h.cpls.values())
    h.clear_writes()  # from the first reset edge on, a write of the old stream is an error
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_ni.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk)
    late = sum(len(v) for v in h.cpls.values()) - ncpl
    assert late == 0, f"{late} completions after the reset"
    assert not h.wr_errors, f"writes after the reset: {h.wr_errors[:3]}"
    # The reset also restarts the test bench's tag counter at 0.
    for s in range(len(h.rf.slots)):
        h.rf.slots[s] = await h.read_slot(s)
    h.issued, h.expect, h.cpls = [], {}, {}
    await stream(h, 40, list(range(16)))
    await h.drain()
    await h.check()
    dut._log.info(f"{len(h.issued)} instructions after the reset, {len(h.launches)} beats")
