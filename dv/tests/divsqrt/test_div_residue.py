"""Residue checking (divide and square root chapter, residue check): a pulse
on res_inj_i[h] arms an injection that the next check of half h consumes;
every iterated element is checked in its round cycle. Here each injection,
made in an idle cycle, is followed by an operation whose active elements all
iterate (FP64: half 0; 32-bit formats: both halves active), and exactly one
res_err_o pulse must appear on half h and none on the other half, in the
cycle after out_valid_o rises (the check cycle); the result stays correct. An injection armed before
a flush survives the flush and is consumed by the next check; a check in
the cycle of a flush is reported exactly once (flush_cycle_checks). The
other tests check that res_err_o never pulses without an injection."""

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
                    elif got[0][0] != h.valid_cycle.get(id(op), -2) + 1:
                        errors.append(f"round {rnd} {op.text()}: pulse in cycle {got[0][0]}, "
                                      f"out_valid_o rose in cycle {h.valid_cycle.get(id(op))}")
    errors += await flush_cycle_checks(h, gen, rng)
    h.check_pulses()
    cfg.finish(dut, "div_residue", h.stats, errors[:10])


async def flush_cycle_checks(h, gen, rng):
    """A residue check and a flush in the same cycle (the requirements' corner
    case: reported exactly once). Chapter: the round stage is cycle L - 1
    (out_valid_o would rise in cycle L), the check cycle is L + 1; the check
    of an operation past its round cycle is reported even when flush_i is
    high in the round or the check cycle, and an operation flushed earlier is
    not checked. So, with an injection armed on half h and an operation
    accepted in cycle 0:

    - flush in cycle L - 1 (the round cycle): one pulse on half h, in cycle
      L + 1 (flush + 2);
    - flush in cycle L (the result just valid): one pulse, in cycle L + 1
      (flush + 1);
    - flush in cycle L - 2 (the remain stage): no pulse; the injection stays
      armed and the next operation's check consumes it.

    A following operation of the same half shows no pulse in the first two
    cases (the injection was consumed once)."""
    errors = []
    for fmt in FMTS:
        for sqrt in (False, True):
            lat = cfg.CHAPTER_LAT[fmt][int(sqrt)]
            for half in ((0,) if fmt == C.FP64 else (0, 1)):
                for at, want in ((lat - 1, "next"), (lat, "same"), (lat - 2, "later")):
                    op = gen.normal_op(fmt, sqrt, act=3)
                    # Flush(k): flush_i in the (k + 1)th cycle after acceptance
                    await h.run([Inject(1 << half), op, Flush(at - 1),
                                 Gap(rng.randint(lat + 4, lat + 12))])
                    t_flush = h.flush_cycles[-1]
                    before = len(h.stats.res_err_pulses)
                    nxt = gen.normal_op(fmt, sqrt, act=3)
                    await h.run([nxt, Gap(4)])
                    got = h.stats.res_err_pulses
                    first = [p for p in got if p[0] <= t_flush + 2 and p[0] >= t_flush - lat]
                    after = got[before:]
                    where = f"{op.text()}: flush in cycle {at} after acceptance"
                    if want == "later":
                        if [p for p in first if p[0] <= t_flush + 2]:
                            errors.append(f"{where}: pulse {first} for an operation flushed "
                                          f"before its round cycle")
                        if [hh for _, hh in after] != [half]:
                            errors.append(f"{where}: next operation's pulses {after}, the "
                                          f"armed injection on half {half} expected")
                        continue
                    cyc = t_flush + 2 if want == "next" else t_flush + 1
                    mine = [p for p in first if p[0] in (t_flush + 1, t_flush + 2)]
                    if mine != [(cyc, half)]:
                        errors.append(f"{where}: pulses {mine}, expected one on half {half} "
                                      f"in cycle {cyc}")
                    if after:
                        errors.append(f"{where}: next operation pulsed {after}; the injection "
                                      f"was consumed by the flushed one")
    return errors
