"""Random streams that mix FP64, FP32, FP16, BF16 and widening instructions on
one register pool, so that producers and consumers of a beat differ in format
and pass structure (whole-beat and 16-bit half-result forwarding, both pipes,
two-pass and single-pass writers of one slot), with random allocation
back-pressure and idle gaps; register file and completions against the
reference model."""

import cocotb
from cocotb.triggers import RisingEdge

import issue_ref as ref
from issue_harness import IssueHarness

NINS = 300
WIDEN_FUNCTS = [ref.ADD, ref.SUB, ref.RSUB, ref.MUL]


async def alloc_noise(dut, rng):
    """Drop allocation ready now and then (completion queue full)."""
    while True:
        await RisingEdge(dut.clk)
        dut.alloc_ready_i.value = int(rng.random() > 0.1)


@cocotb.test()
async def test_issue_mix(dut):
    h = IssueHarness(dut)
    await h.start()
    rng = h.rng
    for r in range(16):
        await h.load_reg(r, h.rand_reg_value(rng.choice([64, 32, 16])))
    noise = cocotb.start_soon(alloc_noise(dut, rng))
    for _ in range(NINS):
        fmt = rng.choice([ref.FMT_FP64, ref.FMT_FP32, ref.FMT_FP16, ref.FMT_BF16])
        w = ref.FMT_WIDTH[fmt]
        widen = w == 16 and rng.random() < 0.3
        if widen:
            lmul = rng.choice([1, 2])
            funct = rng.choice(WIDEN_FUNCTS)
            vd = rng.choice(range(8, 16, 2 * lmul))
            vs1, vs2 = rng.choice(range(0, 8, lmul)), rng.choice(range(0, 8, lmul))
        else:
            lmul = rng.choice([1, 1, 2, 4])
            funct = rng.randrange(12)
            pool = list(range(0, 16, lmul))
            vd, vs1, vs2 = rng.choice(pool), rng.choice(pool), rng.choice(pool)
        vlmax = lmul * h.bpr * h.bw // w
        vl = rng.choice([vlmax, vlmax, rng.randint(0, vlmax)])
        await h.issue(h.make(funct, fmt, vd=vd, vs1=vs1, vs2=vs2, vl=vl, lmul=lmul,
                             rm=rng.randrange(5), vscalar=rng.random() < 0.1,
                             scalar=h.rand_elem(w, fmt == ref.FMT_BF16),
                             trap_en=rng.choice([0, 0, 0, 1, 4, 16]), widen=widen))
        if rng.random() < 0.05:
            for _ in range(rng.randint(1, 10)):
                await RisingEdge(dut.clk)
    noise.cancel()
    dut.alloc_ready_i.value = 1
    await h.drain(4000)
    await h.check()
    dut._log.info(f"{len(h.issued)} instructions, {len(h.launches)} beats, "
                  f"{h.stalls} issue stall cycles")
