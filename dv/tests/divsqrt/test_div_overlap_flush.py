"""Flush in every phase of the overlapped lane (divide and square root
chapter, Handshake, latency and abort: a flush drops every operation in
every stage, the one accepted in the flush cycle included; out_valid_o is
low in the flush cycle and never raised for a dropped operation; the lane is
empty from the next cycle).

Streams of random operations (mostly iterating, some special, every format
and operation) are presented back to back while out_ready_i follows bursts
(high, or low for up to 30 cycles, so that results are held and the
pipeline fills behind them). A flush is raised when the stage model shows
the target phase occupied with at least two operations in the lane,
targets taken in turn: A (operand preparation), I (iteration), T (remain),
R (round), O1 (a result in its first output cycle) and Oh (a result held by
back-pressure, the write port stalled); an operation is presented in the
flush cycle whenever the stream has one left. The operations after each
flush must complete correctly. Checked: the stage model every cycle
(in_ready_o, out_valid_o, iter_o; after a flush the lane is empty),
results, flags and tags against the reference model, no output for a
dropped operation (a result with nothing outstanding is an error), and
each target phase met by at least MIN_PER_PHASE flushes."""

import random

import cocotb

import div_config as cfg
from div_overlap_harness import OverlapHarness
from div_policies import Both, Bursts, PhaseEvents, random_stream
from div_stream import StreamGen

PHASES = ("A", "I", "T", "R", "O1", "Oh")
FLUSHES = 240
MIN_PER_PHASE = 20


@cocotb.test()
async def div_overlap_flush(dut):
    gen = StreamGen(salt=0xA00)
    rng = random.Random(cfg.SEEDS["flush"] ^ 0x0F0F)
    h = OverlapHarness(dut)
    await h.start()
    flusher = PhaseEvents(rng, PHASES, FLUSHES, "flush", min_occ=2)
    rounds = 0
    while flusher.done < FLUSHES and rounds < 200:
        rounds += 1
        await h.stream(random_stream(gen, rng, 40), ready_fn=Bursts(rng),
                       event_fn=Both(flusher))
    errors = []
    for p in PHASES:
        if h.flush_phases[p] < MIN_PER_PHASE:
            errors.append(f"only {h.flush_phases[p]} flushes met phase {p} "
                          f"(at least {MIN_PER_PHASE} wanted)")
    dut._log.info("flushes %d (targets skipped %d); per occupied phase %s; stage model "
                  "differences %s", len(h.flush_cycles), flusher.skipped,
                  dict(h.flush_phases), dict(h.mismatches))
    cfg.finish(dut, "div_overlap_flush", h.stats, errors)
