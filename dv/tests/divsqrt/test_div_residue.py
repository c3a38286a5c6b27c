"""Residue checking (divide and square root chapter, residue check): a pulse
on res_inj_i[h] arms an injection that the next check of half h consumes;
every iterated element is checked in its round cycle. Here each injection,
made in an idle cycle, is followed by an operation whose active elements all
iterate (FP64: half 0; 32-bit formats: both halves active), and exactly one
res_err_o pulse must appear on half h and none on the other half, in the
cycle out_valid_o rises; the result stays correct. An injection armed before
a flush survives the flush and is consumed by the next check. The other
tests check that res_err_o never pulses without an injection."""

import random

import cocotb

import div_config as cfg
from div_harness import DivHarness, Flush, Gap, Inject
from div_stream import FMTS, StreamGen
from model import consts as C


@cocotb.test()
async def div_residue(dut):
    gen = StreamGen(salt=0x400)
    rng = random.Random(cfg.SEEDS["residue"])
    h = DivHarness(dut, p_ready=1.0)
    await h.start()
    errors = []
    for rnd in range(4):
        for fmt in FMTS:
            for sqrt in (False, True):
                for half in ((0,) if fmt == C.FP64 else (0, 1)):
                    op = gen.normal_op(fmt, sqrt, act=3)
                    items = [Inject(1 << half)]
                    if rnd == 3:  # the injection stays armed across a flush
                        items += [gen.normal_op(fmt, sqrt, act=3), Flush(2)]
                    items += [op, Gap(rng.randint(3, 20))]
                    before = len(h.stats.res_err_pulses)
                    await h.run(items)
                    got = h.stats.res_err_pulses[before:]
                    if [hh for _, hh in got] != [half]:
                        errors.append(f"round {rnd} {op.text()}: injection on half {half}: "
                                      f"pulses (cycle, half) {got}")
                    elif got[0][0] != h.valid_cycle.get(id(op)):
                        errors.append(f"round {rnd} {op.text()}: pulse in cycle {got[0][0]}, "
                                      f"out_valid_o rose in cycle {h.valid_cycle.get(id(op))}")
    h.check_pulses()
    cfg.finish(dut, "div_residue", h.stats, errors[:10])
