"""FP16 and BF16 two-pass beats and widening FP16/BF16-to-FP32 operations
(ADD, SUB, RSUB, MUL; the accumulate forms need an FP32 addend from the lane)
in random order with hazards; results and completions against the reference
model arithmetic (SoftFloat for FP16, the exact path for BF16)."""

import cocotb

import issue_ref as ref
from issue_harness import IssueHarness


@cocotb.test()
async def test_issue_fp16(dut):
    h = IssueHarness(dut)
    await h.start()
    rng = h.rng
    for fmt in (ref.FMT_FP16, ref.FMT_BF16):
        bf16 = fmt == ref.FMT_BF16
        for r in range(16):
            await h.load_reg(r, h.rand_reg_value(16, bf16))
        for _ in range(120):
            widen = rng.random() < 0.4
            if widen:
                funct = rng.choice([ref.ADD, ref.SUB, ref.RSUB, ref.MUL])
                vd = rng.choice([8, 12])
                vs1, vs2 = rng.choice([0, 2, 4, 6]), rng.choice([0, 2, 4, 6])
                lmul = 1
            else:
                funct = rng.randrange(12)
                lmul = rng.choice([1, 2])
                pool = list(range(0, 8, lmul))
                vd, vs1, vs2 = rng.choice(pool), rng.choice(pool), rng.choice(pool)
            vlmax = lmul * h.bpr * h.bw // 16
            vl = rng.choice([vlmax, rng.randint(0, vlmax)])
            await h.issue(h.make(funct, fmt, vd=vd, vs1=vs1, vs2=vs2, vl=vl, lmul=lmul,
                                 rm=rng.randrange(5), vscalar=rng.random() < 0.15,
                                 scalar=h.rand_elem(16, bf16), trap_en=rng.choice([0, 0, 1]),
                                 widen=widen))
        await h.drain()
    await h.check()
    dut._log.info(f"{len(h.issued)} instructions, {len(h.launches)} beats, "
                  f"{h.stalls} issue stall cycles")
