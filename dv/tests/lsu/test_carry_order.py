"""Load-store unit: the carried boundary beat of consecutive unit-stride loads
against stores to its bytes (LSU chapter, Loads, Carried boundary beat)."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, TEST_TIMEOUT_US


def reads_of(env, beat_addr, first):
    """Read bursts from index `first` of the AR log that cover the bus beat."""
    bb = env.geo.bb
    return sum(1 for a, n, _ in env.ar_log[first:] if a <= beat_addr < a + n * bb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_carry_order(dut):
    """L1 ends inside a bus beat and L2 starts at L1's end. A store between
    them (case A) or older than L1 and written after L1's read (case B)
    writes the bytes L2 takes from that beat: L2 must see the store, so the
    beat is read again. A store after L2 (case C) must not be seen by L2, and
    the beat is read once (the carried beat). The memory takes a read's data
    at its AR handshake and answers 60 cycles later, so in case B L1's data
    (without the store) is still in flight when the store is acknowledged and
    L2 may take its first step. Every case checks memory and registers
    against the model."""
    geo = Geometry(CONFIG)
    bb = geo.bb
    rng = random.Random(SEED + 2100)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=60, read_at="ar")
    vl = geo.vlen // 32  # one register of FP32 elements
    nbytes = vl * 4
    area = 0x4000
    wrong = []  # cases whose shared beat was read a number of times the rule does not give
    for it in range(12):
        case = "ABC"[it % 3]
        off = rng.randrange(1, bb // 4) * 4  # element-aligned, not bus-beat aligned
        base = area + it * 0x400 + off
        end = base + nbytes
        shared = end // bb * bb
        l1 = Instr("ld", 0, 32, 1, vl, base)
        # L2 of every case has a register of its own (checked at the end)
        l2 = Instr("ld", 1 + it, 32, 1, vl, end)
        st = Instr("st", 16 + it % 8, 32, 1, 1, end)
        first = len(env.ar_log)
        if case == "A":
            prog = [l1, st, l2]
        elif case == "B":
            prog = [st, l1, l2]
        else:
            prog = [l1, l2, st]
        if case == "B":
            # the store cannot read its data for a few cycles: L1's AR (the
            # memory's read) comes before the store's write
            dut.rd_gnt_en.value = 0
        for ins in prog:
            await env.issue(ins)
        if case == "B":
            await ClockCycles(dut.clk, 10)
            dut.rd_gnt_en.value = 1
        assert await env.wait_all(), f"case {case}: program did not complete"
        for ins in prog:
            assert ins.cpl is not None and ins.cpl[:2] == (0, 0), f"{ins}: completion {ins.cpl}"
            if ins.kind == "ld":
                model.load(ins)
            else:
                model.store(ins)
        n = reads_of(env, shared, first)
        dut._log.info(f"case {case} off {off}: bus beat {shared:#x} read {n} times")
        if n != (1 if case == "C" else 2):
            wrong.append((case, off, n))
    # data first (memory and registers against the model), then the reads
    await check_state(env, model, sub)
    assert not wrong, f"shared beat read counts (case, offset, reads) off the rule: {wrong}"
