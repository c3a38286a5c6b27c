"""Response order under heavy back-pressure: TREADY mostly low, many bus
errors, no traps; nothing lost, nothing reordered."""

import cocotb

from commit_env import CommitEnv


@cocotb.test()
async def commit_backpressure(dut):
    env = CommitEnv(dut, seed=22)
    env.n_cmds = 1500
    env.ready_prob = 0.15
    env.trap_rate = 0.0
    env.mcheck_rate = 0.0
    env.illegal_rate = 0.0
    env.buserr_rate = 0.6
    await env.start()
    await env.run()
    env.finish("commit_backpressure")
