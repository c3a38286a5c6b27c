"""Reset values, write/read-back of every RW register, byte strobes,
unmapped addresses (read 0, OKAY) and writes to read-only registers."""

import random

import cocotb

import regs_map as R
from regs_env import RegsEnv

ATTR_MASK = 0x0000_77FF  # ARCACHE[3:0] AWCACHE[7:4] ARPROT[10:8] AWPROT[14:12]
INJECT_MASK = 0x0001_F736  # TARGET[2:1] PIPE[5:4] LANE[10:8] BLOCK[15:12] SUB[16]
MPU_ATTR_MASK = 0x7


@cocotb.test()
async def test_regs_rw(dut):
    env = RegsEnv(dut)
    await env.start()
    rng = random.Random(5 + env.config)
    nmpu = env.cfg["nmpu"]

    # reset values
    resets = {R.CTRL: 0, R.IRQ_EN: 0, R.IRQ_STATUS: 0, R.WDOG_LIMIT: 0, R.AXI_TIMEOUT: 0,
              R.AXI_ATTR: 0x33, R.SAF_SYND: 0, R.SAF_FIRST: 0, R.SAF_LEVEL: 0,
              R.SAF_INJECT: 0, R.LC_CTRL: 0, R.LC_STATUS: 0, R.LC_PASSCNT: 0,
              R.LC_RESULT: 0}
    for i in range(nmpu):
        for ofs in (0, 4, 8):
            resets[R.MPU_BASE0 + 16 * i + ofs] = 0
    for addr, exp in resets.items():
        got = await env.read(addr)
        assert got == exp, f"reset value of {addr:#x}: {got:#x} != {exp:#x}"

    # read/write registers: full-word writes of random values
    rw = {R.WDOG_LIMIT: 0xFFFF_FFFF, R.AXI_TIMEOUT: 0xFFFF_FFFF, R.AXI_ATTR: ATTR_MASK,
          R.IRQ_EN: 0x3, R.SAF_INJECT: INJECT_MASK}
    for i in range(nmpu):
        rw[R.MPU_BASE0 + 16 * i] = 0xFFFF_FFFF
        rw[R.MPU_BASE0 + 16 * i + 4] = 0xFFFF_FFFF
        rw[R.MPU_BASE0 + 16 * i + 8] = MPU_ATTR_MASK
    model = {a: resets.get(a, 0) for a in rw}
    for _ in range(2):
        for addr, mask in rw.items():
            v = rng.getrandbits(32)
            if addr == R.SAF_INJECT:
                v &= ~1  # ARM would inject; covered by the safety test
            await env.write(addr, v)
            model[addr] = v & mask
        for addr in rw:
            got = await env.read(addr)
            assert got == model[addr], f"read-back {addr:#x}: {got:#x} != {model[addr]:#x}"

    # byte strobes: single-byte writes change only their byte
    for addr in (R.WDOG_LIMIT, R.AXI_TIMEOUT, R.MPU_BASE0 + 4):
        for b in range(4):
            v = rng.getrandbits(8) << (8 * b)
            await env.write(addr, v, nbytes=1, offset=b)
            model[addr] = (model[addr] & ~(0xFF << (8 * b))) | v
            got = await env.read(addr)
            assert got == model[addr], f"strobe byte {b} of {addr:#x}: {got:#x}"

    # unmapped addresses read 0 and respond OKAY; writes to them do nothing
    unmapped = [0x02C, 0x03C, 0x054, 0x0FC, 0x210, 0x23C, 0x258, 0x290, 0x2BC,
                0xFFC]
    unmapped.append(R.MPU_BASE0 + 16 * nmpu)  # first region past the configuration
    unmapped.append(R.MPU_BASE0 + 12)  # fourth word of a region
    for addr in unmapped:
        await env.write(addr, 0xFFFF_FFFF)
        got = await env.read(addr)
        assert got == 0, f"unmapped {addr:#x} reads {got:#x}"

    # read-only registers ignore writes
    dut.st_perf_cycles_i.value = 0x1234_5678
    dut.st_perf_stall_i.value = 0x0BAD_F00D
    for addr in (R.STATUS, R.PERF_CYCLES, R.PERF_STALL, R.SAF_FIRST, R.SAF_LEVEL, R.LC_STATUS,
                 R.LC_RESULT):
        before = await env.read(addr)
        await env.write(addr, ~before & 0xFFFF_FFFF)
        assert await env.read(addr) == before, f"read-only {addr:#x} changed"
    assert await env.read(R.PERF_CYCLES) == 0x1234_5678
    assert await env.read(R.PERF_STALL) == 0x0BAD_F00D
    for addr in rw:
        got = await env.read(addr)
        assert got == model[addr], f"{addr:#x} disturbed: {got:#x} != {model[addr]:#x}"
