"""Clock-crossing cells with two unrelated clocks (ogv_sync_tb).

src_clk 10 ns, dst_clk 7.3 ns with a start offset. Checks: the reset
synchronizers release two edges after the asynchronous reset and assert at
once; the level synchronizer follows within three destination cycles; every
pulse sent arrives exactly once; every word sent through the handshake
arrives once, in order, with dst_valid_o a one-cycle pulse; the clock gate
passes edges only while enabled (or in test mode).
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from tb_util import harness_ports, iterations

N_WORDS = iterations(full=60, ci=30)
N_PULSES = iterations(full=40, ci=20)


async def count_edges(sig, n_store, stop):
    while not stop[0]:
        await RisingEdge(sig)
        n_store[0] += 1


@cocotb.test()
async def test_sync(dut):
    dut = harness_ports(dut, "sync")
    rng = random.Random(99)
    for s in (dut.src_level_i, dut.src_pulse_i, dut.src_valid_i, dut.gate_en_i,
              dut.gate_test_en_i):
        s.value = 0
    dut.src_data_i.value = 0
    dut.src_arst_ni.value = 0
    dut.dst_arst_ni.value = 0
    cocotb.start_soon(Clock(dut.src_clk, 10, unit="ns").start())
    await Timer(3, unit="ns")
    cocotb.start_soon(Clock(dut.dst_clk, 7300, unit="ps").start())
    await ClockCycles(dut.src_clk, 3)
    await ClockCycles(dut.dst_clk, 3)

    # reset synchronizer: release after two edges of its own clock
    await Timer(1, unit="ns")
    dut.src_arst_ni.value = 1
    dut.dst_arst_ni.value = 1
    await RisingEdge(dut.src_clk)
    await ReadOnly()
    assert int(dut.src_rst_no.value) == 0, "src reset released after one edge"
    await RisingEdge(dut.src_clk)
    await ReadOnly()
    assert int(dut.src_rst_no.value) == 1, "src reset not released after two edges"
    await ClockCycles(dut.dst_clk, 3)
    await ReadOnly()
    assert int(dut.dst_rst_no.value) == 1

    # asynchronous assertion (between clock edges), then release again
    await FallingEdge(dut.src_clk)
    dut.src_arst_ni.value = 0
    await Timer(1, unit="ns")
    assert int(dut.src_rst_no.value) == 0, "reset not asserted asynchronously"
    dut.src_arst_ni.value = 1
    await ClockCycles(dut.src_clk, 3)

    # level synchronizer
    for lvl in (1, 0, 1, 0):
        await FallingEdge(dut.src_clk)
        dut.src_level_i.value = lvl
        seen = False
        for _ in range(4):
            await RisingEdge(dut.dst_clk)
            await ReadOnly()
            if int(dut.dst_level_o.value) == lvl:
                seen = True
                break
        assert seen, f"level {lvl} not through within 4 destination cycles"
        await ClockCycles(dut.dst_clk, 2)

    # pulse synchronizer: pulses at least 4 source cycles apart
    dst_pulses = [0]

    async def watch_pulses():
        while True:
            await RisingEdge(dut.dst_clk)
            await ReadOnly()
            if int(dut.dst_pulse_o.value):
                dst_pulses[0] += 1

    cocotb.start_soon(watch_pulses())
    for _ in range(N_PULSES):
        await FallingEdge(dut.src_clk)
        dut.src_pulse_i.value = 1
        await FallingEdge(dut.src_clk)
        dut.src_pulse_i.value = 0
        await ClockCycles(dut.src_clk, 3 + rng.randrange(4))
    await ClockCycles(dut.dst_clk, 8)
    assert dst_pulses[0] == N_PULSES, f"{dst_pulses[0]} pulses arrived, {N_PULSES} sent"

    # handshake crossing
    sent = [rng.getrandbits(16) for _ in range(N_WORDS)]
    received = []
    long_valid = [0]

    async def receiver():
        prev = 0
        while True:
            await RisingEdge(dut.dst_clk)
            await ReadOnly()
            v = int(dut.dst_valid_o.value)
            if v:
                if prev:
                    long_valid[0] += 1
                received.append(int(dut.dst_data_o.value))
            prev = v

    cocotb.start_soon(receiver())
    i = 0
    await FallingEdge(dut.src_clk)
    while i < N_WORDS:
        # src_ready_o changes only at src_clk edges: its value now decides
        # whether a valid driven now transfers at the next rising edge.
        ready = int(dut.src_ready_o.value)
        if rng.random() < 0.7:
            dut.src_valid_i.value = 1
            dut.src_data_i.value = sent[i]
            if ready:
                i += 1
        else:
            dut.src_valid_i.value = 0
            dut.src_data_i.value = rng.getrandbits(16)
        await FallingEdge(dut.src_clk)
    dut.src_valid_i.value = 0
    await ClockCycles(dut.dst_clk, 10)
    assert long_valid[0] == 0, "dst_valid_o longer than one cycle"
    assert received == sent, "handshake words lost, duplicated or reordered"

    # clock gate
    edges = [0]
    stop = [False]
    cocotb.start_soon(count_edges(dut.gated_clk_o, edges, stop))
    await FallingEdge(dut.dst_clk)
    dut.gate_en_i.value = 0
    await ClockCycles(dut.dst_clk, 10)
    assert edges[0] == 0, "gated clock ran while disabled"
    await FallingEdge(dut.dst_clk)
    dut.gate_en_i.value = 1
    await ClockCycles(dut.dst_clk, 10)
    await FallingEdge(dut.dst_clk)
    dut.gate_en_i.value = 0
    n_on = edges[0]
    assert n_on == 10, f"gated clock gave {n_on} edges in 10 enabled cycles"
    await ClockCycles(dut.dst_clk, 5)
    assert edges[0] == n_on
    dut.gate_test_en_i.value = 1
    await ClockCycles(dut.dst_clk, 5)
    assert edges[0] >= n_on + 4, "test enable does not force the clock on"
    stop[0] = True
