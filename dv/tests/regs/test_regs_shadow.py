"""Shadowed registers: written values reach the core only when SHADOW_APPLY
was written and the core reports idle, all at once; STATUS.SHADOW_PEND reads
1 until then."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import regs_map as R
from regs_env import RegsEnv

SHADOW_PEND = 1 << 2


async def applied(dut, nmpu):
    """Applied set seen by the core now; returns after the next clk falling edge."""
    await ReadOnly()
    mpu = int(dut.cfg_mpu_o.value)
    regions = []
    for i in range(nmpu):
        v = (mpu >> (67 * i)) & ((1 << 67) - 1)
        # mpu_region_t packed: {base[31:0], limit[31:0], en, rd, wr}
        regions.append((v >> 35, (v >> 3) & 0xFFFF_FFFF, (v >> 2) & 1, (v >> 1) & 1, v & 1))
    state = (int(dut.cfg_wdog_limit_o.value), int(dut.cfg_axi_timeout_o.value),
             int(dut.cfg_attr_o.value), regions)
    await FallingEdge(dut.clk)
    return state


def attr_out(attr_reg):
    """cfg_attr_o = {arcache, awcache, arprot, awprot} from the AXI_ATTR layout."""
    arc = attr_reg & 0xF
    awc = (attr_reg >> 4) & 0xF
    arp = (attr_reg >> 8) & 0x7
    awp = (attr_reg >> 12) & 0x7
    return (arc << 10) | (awc << 6) | (arp << 3) | awp


@cocotb.test()
async def test_regs_shadow(dut):
    env = RegsEnv(dut)
    await env.start()
    nmpu = env.cfg["nmpu"]
    reset_state = (0, 0, attr_out(0x33), [(0, 0, 0, 0, 0)] * nmpu)
    assert await applied(dut, nmpu) == reset_state, "applied set after reset"

    # busy core: writes and an apply request do not reach the core
    dut.st_idle_i.value = 0
    await env.write(R.WDOG_LIMIT, 1000)
    await env.write(R.AXI_TIMEOUT, 5000)
    await env.write(R.AXI_ATTR, 0x2_1FF)
    regions = []
    for i in range(nmpu):
        base, limit, attr = 0x1000_0000 * (i + 1), 0x1000_0000 * (i + 1) + 0xFFF, 0x5 + (i & 2)
        await env.write(R.MPU_BASE0 + 16 * i, base)
        await env.write(R.MPU_BASE0 + 16 * i + 4, limit)
        await env.write(R.MPU_BASE0 + 16 * i + 8, attr)
        regions.append((base, limit, attr & 1, (attr >> 1) & 1, (attr >> 2) & 1))
    assert (await env.read(R.STATUS)) & SHADOW_PEND == 0
    assert await applied(dut, nmpu) == reset_state, "shadow writes leaked into the core"
    await env.write(R.CTRL, 1)
    assert (await env.read(R.STATUS)) & SHADOW_PEND, "SHADOW_PEND not set"
    await ClockCycles(dut.clk, 50)
    assert await applied(dut, nmpu) == reset_state, "applied while the core was busy"
    assert (await env.read(R.STATUS)) & SHADOW_PEND, "SHADOW_PEND dropped while busy"

    # the core becomes idle: everything applies in one cycle
    new_state = (1000, 5000, attr_out(0x2_1FF), regions)
    await env.clk_fall()
    dut.st_idle_i.value = 1
    await ClockCycles(dut.clk, 1)
    assert await applied(dut, nmpu) == new_state, "not applied on the first idle cycle"
    assert (await env.read(R.STATUS)) & SHADOW_PEND == 0, "SHADOW_PEND still set"

    # a later shadow write without apply changes nothing in the core
    await env.write(R.WDOG_LIMIT, 77)
    assert await env.read(R.WDOG_LIMIT) == 77  # reads return the shadow set
    await ClockCycles(dut.clk, 20)
    assert await applied(dut, nmpu) == new_state
    await env.write(R.CTRL, 1)
    await ClockCycles(dut.clk, 4)
    assert (await applied(dut, nmpu))[0] == 77, "second apply with an idle core"
