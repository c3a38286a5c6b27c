"""Concurrent AXI4-Lite traffic with random backpressure on every channel.

Three streams run at once: one writes and reads back WDOG_LIMIT and
AXI_TIMEOUT, one does the same on the MPU region registers, one keeps reading
ID and CFG0. The AW and W channels of the master are paused independently, so
the register block sees address before data, data before address and both
together; B and R are back-pressured. Every read must return the value of the
latest completed write to that register.
"""

import random

import cocotb
from cocotb.triggers import Combine

import regs_map as R
from regs_env import RegsEnv

N_OPS = 40


def pauses(seed, p):
    rng = random.Random(seed)
    while True:
        yield rng.random() < p


@cocotb.test()
async def test_regs_traffic(dut):
    env = RegsEnv(dut)
    await env.start()
    m = env.axil
    m.write_if.aw_channel.set_pause_generator(pauses(1, 0.5))
    m.write_if.w_channel.set_pause_generator(pauses(2, 0.5))
    m.write_if.b_channel.set_pause_generator(pauses(3, 0.4))
    m.read_if.ar_channel.set_pause_generator(pauses(4, 0.3))
    m.read_if.r_channel.set_pause_generator(pauses(5, 0.4))
    c = env.cfg
    exp_cfg0 = (c["nmpu"] << 24) | ((c["vlen"] // 64) << 16) | (c["nfma"] << 8) | c["nlanes"]

    async def rw_stream(addrs, seed):
        rng = random.Random(seed)
        for _ in range(N_OPS):
            a = rng.choice(addrs)
            v = rng.getrandbits(32)
            await env.write(a, v)
            got = await env.read(a)
            assert got == v, f"{a:#x}: read {got:#x} after writing {v:#x}"

    async def id_stream():
        for _ in range(N_OPS):
            assert await env.read(R.ID) == R.ID_VALUE
            assert await env.read(R.CFG0) == exp_cfg0

    mpu = [R.MPU_BASE0 + 16 * i + o for i in range(c["nmpu"]) for o in (0, 4)]
    await Combine(
        cocotb.start_soon(rw_stream([R.WDOG_LIMIT, R.AXI_TIMEOUT], 11)),
        cocotb.start_soon(rw_stream(mpu, 12)),
        cocotb.start_soon(id_stream()),
    )
