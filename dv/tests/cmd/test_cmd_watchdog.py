"""Command watchdog: a command that issue does not take, a completion-queue
head that does not commit, progress clearing the count, one report per stall,
the held uop of a front-end stall rewritten as MCHECK WATCHDOG,
the sticky status, the trapped drain and the disabled watchdog."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cmd_consts import CLS_CFG, FENCE
from cmd_env import CmdEnv

LIMIT = 20
FSRC_WATCHDOG = 3


async def cycles_until_fault(env, max_cycles):
    """Cycles until wdog_fault_valid is seen, and the number of report cycles."""
    d = env.dut
    first, count = None, 0
    for c in range(max_cycles):
        await FallingEdge(d.clk)
        await ReadOnly()
        if int(d.wdog_fault_valid.value):
            count += 1
            if first is None:
                first = c
    return first, count


@cocotb.test()
async def cmd_watchdog(dut):
    env = CmdEnv(dut, seed=14)
    await env.start()
    errors = []
    d = dut
    # 1. watchdog off: a stuck command gives no report
    env.hold_ready = True
    env.send([CLS_CFG | (FENCE << 4)])
    first, _ = await cycles_until_fault(env, 5 * LIMIT)
    if first is not None:
        errors.append("report with the watchdog off")
    # 2. stuck in the front end: report after LIMIT stalled cycles (counted
    # from the limit write, the command being pending all along)
    await FallingEdge(d.clk)
    d.wdog_limit.value = LIMIT
    first, count = await cycles_until_fault(env, 4 * LIMIT)
    # The limit applies from the cycle it is written: the LIMIT-th stalled
    # cycle hits it and the registered report follows one cycle later.
    if first != LIMIT - 1 or count != 1:
        errors.append(f"front-end stall: first report at {first}, {count} report cycles")
    if not int(d.wdog_expired.value):
        errors.append("expired status not set")
    # the held FENCE has not issued: it becomes an MCHECK WATCHDOG uop
    env.wdog_marks.add(env.received)
    info = int(d.wdog_fault_info.value)
    if info >> (len(d.wdog_fault_info) - 3) != FSRC_WATCHDOG:
        errors.append(f"fault source field {info:#x}")
    # 3. progress: issue takes the command; the expired status stays
    env.hold_ready = False
    await env.drain()
    # 4. completion queue head without commit, a commit just before the limit
    await FallingEdge(d.clk)
    d.ctl_cq_busy.value = 1
    first, _ = await cycles_until_fault(env, LIMIT - 4)
    await FallingEdge(d.clk)
    d.ctl_commit_valid.value = 1
    await FallingEdge(d.clk)
    d.ctl_commit_valid.value = 0
    if first is not None:
        errors.append(f"report at {first} although the count was below the limit")
    first, count = await cycles_until_fault(env, 3 * LIMIT)
    if first != LIMIT - 1 or count != 1:
        errors.append(f"commit stall: first report at {first}, {count} report cycles")
    # 5. trapped: the completion queue drains FLUSHED entries, no stall
    await FallingEdge(d.clk)
    d.ctl_commit_valid.value = 1
    await FallingEdge(d.clk)
    d.ctl_commit_valid.value = 0
    d.ctl_trapped.value = 1
    first, _ = await cycles_until_fault(env, 3 * LIMIT)
    if first is not None:
        errors.append("report while trapped")
    if not int(d.wdog_expired.value):
        errors.append("expired status not sticky")
    for e in errors:
        dut._log.error(e)
    assert not errors
    env.finish("cmd_watchdog")
