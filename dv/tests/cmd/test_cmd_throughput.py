"""Throughput: one-beat commands at one uop per cycle end to end, two-beat
load frames at one per two cycles (s_cmd takes one beat per cycle)."""

import cocotb

from cmd_consts import CLS_FMA, CLS_LOAD, FP32
from cmd_env import CmdEnv

N = 200


@cocotb.test()
async def cmd_throughput(dut):
    env = CmdEnv(dut, seed=15)
    await env.start()
    for i in range(N):
        env.send([CLS_FMA | (4 << 4) | (FP32 << 28) | ((i % 32) << 10)])
    await env.drain()
    span1 = env.uop_cycles[-1] - env.uop_cycles[0]
    mark = len(env.uop_cycles)
    for i in range(N):
        env.send([CLS_LOAD | (FP32 << 28), 0x1000 + 64 * i])
    await env.drain()
    span2 = env.uop_cycles[-1] - env.uop_cycles[mark]
    dut._log.info("one-beat frames: %d uops in %d cycles; two-beat: %d in %d",
                  N, span1 + 1, N, span2 + 1)
    assert span1 == N - 1, f"one-beat commands: {N} uops took {span1 + 1} cycles"
    assert span2 == 2 * (N - 1), f"two-beat commands: {N} uops took {span2 + 1} cycles"
    env.finish("cmd_throughput")
