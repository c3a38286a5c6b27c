"""Trap-heavy program: frequent traps, machine checks and illegal commands,
full completion queue, fast allocation, so that allocations land in the trap
and flush cycles."""

import cocotb

from commit_env import CommitEnv


@cocotb.test()
async def commit_traps(dut):
    env = CommitEnv(dut, seed=23)
    env.n_cmds = 2000
    env.alloc_prob = 1.0
    env.ready_prob = 0.9
    env.trap_rate = 0.08
    env.mcheck_rate = 0.04
    env.illegal_rate = 0.06
    env.max_delay = 8
    await env.start()
    await env.run()
    env.finish("commit_traps")
