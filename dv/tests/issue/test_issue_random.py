"""Random FP32/FP64 FMA-class instruction streams over a small register pool
(RAW, WAW and WAR hazards at beat granularity, both pipes, partial beats,
scalar operands, all rounding modes, trap enables); register file and every
completion compared with the SoftFloat reference model."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness


@cocotb.test()
async def test_issue_random(dut):
    h = IssueHarness(dut)
    await h.start()
    rng = h.rng
    for fmt in (ref.FMT_FP32, ref.FMT_FP64):
        w = ref.FMT_WIDTH[fmt]
        for r in range(16):
            await h.load_reg(r, h.rand_reg_value(w))
        for _ in range(150):
            lmul = rng.choice([1, 1, 2])
            pool = list(range(0, 16, lmul))
            vlmax = lmul * h.bpr * h.bw // w
            vl = rng.choice([vlmax, vlmax, rng.randint(0, vlmax)])
            ins = h.make(
                funct=rng.randrange(12), fmt=fmt, vd=rng.choice(pool), vs1=rng.choice(pool),
                vs2=rng.choice(pool), vl=vl, lmul=lmul, rm=rng.randrange(5),
                vscalar=rng.random() < 0.15, scalar=h.rand_elem(w),
                trap_en=rng.choice([0, 0, 0, 1, 16, 4]))
            await h.issue(ins)
            if rng.random() < 0.1:
                for _ in range(rng.randint(1, 12)):
                    await cocotb.triggers.RisingEdge(dut.clk)
        await h.drain()
    await h.check()
    dut._log.info(f"{len(h.issued)} instructions, {len(h.launches)} beats, "
                  f"{h.stalls} issue stall cycles")
