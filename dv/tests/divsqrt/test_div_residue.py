"""Residue checking: with res_inj_i set for one idle cycle on half h, the
next operation that checks half h (FP64: half 0; 32-bit formats: either half,
both halves active) raises exactly one res_err_o pulse on half h and none on
the other half; its result stays correct. The other tests check that
res_err_o never pulses without an injection."""

import random

import cocotb

import div_config as cfg
from div_harness import DivHarness, Gap, Inject
from div_stream import FMTS, StreamGen
from model import consts as C


@cocotb.test()
async def div_residue(dut):
    gen = StreamGen(salt=0x400)
    rng = random.Random(cfg.SEEDS["residue"])
    h = DivHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    for rnd in range(6):
        for fmt in FMTS:
            for sqrt in (False, True):
                for half in ((0,) if fmt == C.FP64 else (0, 1)):
                    op = gen.op(fmt, sqrt)
                    while op.act != (1 if fmt == C.FP64 else 3):
                        op = gen.op(fmt, sqrt)
                    before = len(h.stats.res_err_pulses)
                    await h.run([Inject(1 << half), op, Gap(rng.randint(5, 30))])
                    got = h.stats.res_err_pulses[before:]
                    if [hh for _, hh in got] != [half]:
                        errors.append(f"round {rnd} {op.text()}: injection on half {half}: "
                                      f"pulses {got}")
    h.check_pulses()
    cfg.finish(dut, "div_residue", h.stats, errors[:10])
