"""Random program: configuration, illegal, FMA, load and store entries with
out-of-order completions, traps and machine checks, FLUSHED drains and
CLRTRAP, bus errors and response back-pressure."""

import cocotb

from commit_env import CommitEnv


@cocotb.test()
async def commit_random(dut):
    env = CommitEnv(dut, seed=21)
    env.n_cmds = 3000
    await env.start()
    await env.run()
    env.finish("commit_random")
