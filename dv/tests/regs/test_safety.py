"""Safety manager through the register block: each fault source sets its
syndrome bit, counter and the fault level; the first error since the
syndrome was clear is recorded; counters saturate at 255 and clear on write;
syndrome W1C lowers the level; residue reports are counted per block code
(SAF_RCNT: once per cycle and block, saturating, cleared on write); latency
from a report to fault_level_o and irq_fault_o is measured (the
specification's limit is 8 clk cycles); an injection write produces one
one-cycle inject_o."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import regs_map as R
from regs_env import RegsEnv, info_bits

LATENCY_LIMIT = 8


def port(dut, src):
    return {R.SRC_ECC_CE: dut.ecc_ce_valid_i, R.SRC_ECC_UE: dut.ecc_ue_valid_i,
            R.SRC_WATCHDOG: dut.wdog_valid_i, R.SRC_AXI_TMO: dut.axi_tmo_valid_i,
            R.SRC_LANE_CMP: dut.lane_cmp_valid_i}[src]


async def report(env, src, info=0, res_port=0, cycles=1):
    """One report of src lasting `cycles` clk cycles; returns nothing."""
    dut = env.dut
    await FallingEdge(dut.clk)
    if src == R.SRC_RESIDUE:
        dut.res_info_i.value = info << (13 * res_port)
        dut.res_valid_i.value = 1 << res_port
    else:
        dut.other_info_i.value = info
        port(dut, src).value = 1
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.res_valid_i.value = 0
    for s in (R.SRC_ECC_CE, R.SRC_ECC_UE, R.SRC_WATCHDOG, R.SRC_AXI_TMO, R.SRC_LANE_CMP):
        port(dut, s).value = 0


async def clear_all(env):
    await env.write(R.SAF_SYND, 0x3F)
    await env.write(R.IRQ_STATUS, 3)
    for s in range(6):
        await env.write(R.SAF_CNT0 + 4 * s, 0)


@cocotb.test()
async def test_safety(dut):
    env = RegsEnv(dut)
    await env.start()
    await env.write(R.IRQ_EN, 2)
    worst_level = worst_irq = 0

    for src in range(6):
        info = info_bits(src=7, pipe=(src + 1) & 3, lane=src & 7, block=(src * 3) & 15,
                         sub=src & 1)
        # measured latency: report valid in cycle 0 (checker output), count clk
        # edges until fault_level_o and irq_fault_o show it
        await FallingEdge(dut.clk)
        if src == R.SRC_RESIDUE:
            dut.res_info_i.value = info << 13
            dut.res_valid_i.value = 2
        else:
            dut.other_info_i.value = info
            port(dut, src).value = 1
        exp_level = R.SRC_LEVEL[src]
        lvl_lat = irq_lat = None
        for n in range(1, 20):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if lvl_lat is None and int(dut.fault_level_o.value) == exp_level:
                lvl_lat = n
            if irq_lat is None and int(dut.irq_fault_o.value):
                irq_lat = n
            await FallingEdge(dut.clk)
            dut.res_valid_i.value = 0
            if src != R.SRC_RESIDUE:
                port(dut, src).value = 0
            if lvl_lat and irq_lat:
                break
        dut._log.info(f"source {src}: level after {lvl_lat}, interrupt after {irq_lat} cycles")
        assert lvl_lat is not None and lvl_lat <= LATENCY_LIMIT, f"level latency {lvl_lat}"
        assert irq_lat is not None and irq_lat <= LATENCY_LIMIT, f"interrupt latency {irq_lat}"
        worst_level = max(worst_level, lvl_lat)
        worst_irq = max(worst_irq, irq_lat)

        assert await env.read(R.SAF_SYND) == 1 << src
        assert await env.read(R.SAF_LEVEL) == exp_level
        assert await env.read(R.SAF_CNT0 + 4 * src) == 1
        first = await env.read(R.SAF_FIRST)
        exp_first = (1 << 31) | src | (((src + 1) & 3) << 4) | ((src & 7) << 8) \
            | (((src * 3) & 15) << 12) | ((src & 1) << 16)
        assert first == exp_first, f"first error {first:#x} != {exp_first:#x}"
        # a second source does not replace the first error; level is the max
        other = (src + 3) % 6
        await report(env, other, info_bits(pipe=1))
        assert await env.read(R.SAF_FIRST) == exp_first, "first error overwritten"
        assert await env.read(R.SAF_SYND) == (1 << src) | (1 << other)
        exp_max = max(R.SRC_LEVEL[src], R.SRC_LEVEL[other])
        assert await env.read(R.SAF_LEVEL) == exp_max
        # clearing one source leaves the other's level; clearing both re-arms FIRST
        await env.write(R.SAF_SYND, 1 << src)
        assert await env.read(R.SAF_SYND) == 1 << other
        assert await env.read(R.SAF_LEVEL) == R.SRC_LEVEL[other]
        assert (await env.read(R.SAF_FIRST)) >> 31 == 1, "FIRST cleared while faults remain"
        await env.write(R.SAF_SYND, 1 << other)
        assert await env.read(R.SAF_LEVEL) == 0
        await ReadOnly()
        assert int(dut.fault_level_o.value) == 0, "fault_level_o held after clear"
        assert (await env.read(R.SAF_FIRST)) >> 31 == 0, "FIRST not re-armed"
        await clear_all(env)

    # simultaneous reports: the lowest source index is the first error
    await FallingEdge(dut.clk)
    dut.other_info_i.value = info_bits(lane=5)
    dut.wdog_valid_i.value = 1
    dut.ecc_ue_valid_i.value = 1
    await FallingEdge(dut.clk)
    dut.wdog_valid_i.value = 0
    dut.ecc_ue_valid_i.value = 0
    first = await env.read(R.SAF_FIRST)
    assert first & 7 == R.SRC_ECC_UE and (first >> 8) & 7 == 5, f"first {first:#x}"
    assert await env.read(R.SAF_LEVEL) == 3
    await clear_all(env)

    # counter saturates at 255 (one count per reporting cycle) and clears on write
    await report(env, R.SRC_ECC_CE, cycles=300)
    assert await env.read(R.SAF_CNT0 + 4 * R.SRC_ECC_CE) == 255
    await env.write(R.SAF_CNT0 + 4 * R.SRC_ECC_CE, 0)
    assert await env.read(R.SAF_CNT0 + 4 * R.SRC_ECC_CE) == 0
    assert await env.read(R.SAF_SYND) == 1 << R.SRC_ECC_CE, "counter clear touched syndrome"
    await clear_all(env)

    # residue counters per block code: one count per cycle and block, both ports
    # reporting the same block count once, two blocks count each; saturation,
    # clear on write, nothing for the other blocks
    async def res_both(info0, info1, cycles=1):
        await FallingEdge(dut.clk)
        dut.res_info_i.value = info0 | (info1 << 13)
        dut.res_valid_i.value = 3
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.res_valid_i.value = 0

    for b in range(R.NRBLK):  # the residue reports above counted block 0
        await env.write(R.SAF_RCNT0 + 4 * b, 0)
    await report(env, R.SRC_RESIDUE, info_bits(block=9), res_port=0)
    await res_both(info_bits(block=3), info_bits(block=3, sub=1))
    await res_both(info_bits(block=3), info_bits(block=8))
    exp = {b: 0 for b in range(R.NRBLK)}
    exp.update({9: 1, 3: 2, 8: 1})
    got = {b: await env.read(R.SAF_RCNT0 + 4 * b) for b in range(R.NRBLK)}
    assert got == exp, f"per-block residue counters {got}, expected {exp}"
    assert await env.read(R.SAF_CNT0 + 4 * R.SRC_RESIDUE) == 3, "residue source counter"
    await env.write(R.SAF_RCNT0 + 4 * 3, 0)
    assert await env.read(R.SAF_RCNT0 + 4 * 3) == 0, "per-block counter not cleared"
    assert await env.read(R.SAF_RCNT0 + 4 * 9) == 1, "clear touched another block"
    await report(env, R.SRC_RESIDUE, info_bits(block=5), res_port=1, cycles=300)
    assert await env.read(R.SAF_RCNT0 + 4 * 5) == 255, "per-block counter does not saturate"
    assert await env.read(R.SAF_RCNT0 + 4 * R.NRBLK) == 0, "past the last block is unmapped"
    for b in range(R.NRBLK):
        await env.write(R.SAF_RCNT0 + 4 * b, 0)
    await clear_all(env)

    # injection: one one-cycle pulse per arming write, fields as written
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            v = int(dut.inject_o.value)
            if v >> 12:
                pulses.append(v & 0xFFF)

    cocotb.start_soon(watch())
    # TARGET=2 (ECC double), PIPE=1, LANE=3, BLOCK=5, SUB=1, ARM
    word = (2 << 1) | (1 << 4) | (3 << 8) | (5 << 12) | (1 << 16)
    await env.write(R.SAF_INJECT, word | 1)
    await ClockCycles(dut.clk, 10)
    # inject_t packed: {valid, target[1:0], pipe[1:0], lane[2:0], block[3:0], sub}
    exp = (2 << 10) | (1 << 8) | (3 << 5) | (5 << 1) | 1
    assert pulses == [exp], f"inject pulses {pulses}"
    assert await env.read(R.SAF_INJECT) == word, "ARM does not read 0 or fields lost"
    await env.write(R.SAF_INJECT, word)  # no ARM: no pulse
    await ClockCycles(dut.clk, 10)
    assert len(pulses) == 1
    dut._log.info(f"worst latency: level {worst_level}, interrupt {worst_irq} clk cycles")
