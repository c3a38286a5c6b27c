"""Flush during the restore, and machine checks without a restore (commit
chapter, Trap sequence and Machine checks). A traps with a large restore
(LMUL 8, plus a younger saving FMA); a push arrives in the ctl.flush cycle
(the save of a write granted the cycle before the flush) and must be
restored first; during the restore issue keeps allocating (ordinary uops
and FLUSHED shortcuts: all must complete FLUSHED) and the units send
reports for the younger entries (ignored). Then an instruction alone in
the queue reports a machine check (ECC_UE) after pushing entries: MCHECK
response; the restore writes, if any, are its own entries youngest-first
(its destination is unspecified; nothing younger to restore). Then the
watchdog pulses while an instruction with pushed entries is alone at the
head: MCHECK with cause WATCHDOG (the load never reports), and likewise
only its own entries, if any, restored. The younger instructions of a
machine check are restored in commit_hb_mcheck."""

import cocotb

from hb_env import C_ECC_UE, C_FP, C_WATCHDOG, ST_FLUSHED, ST_MCHECK, ST_TRAP, HbEnv


@cocotb.test()
async def commit_hb_flush(dut):
    env = HbEnv(dut, seed=47)
    await env.start()
    await env.cycles(5)
    lm = 3
    a = env.alloc(env.uop("fma", vd=8, lmul=lm, trap_en=4))
    y = env.alloc(env.uop("fma", vd=16, lmul=0))
    z = env.alloc(env.uop("fma", vd=24, lmul=0))
    for r in (a, y, z):
        await env.wait_allocated(r)
    n0 = len(env.pushed)
    t = env.cycle + 2
    for k, s in enumerate(env.slots(a)):
        env.push(t + k // 2, a, s)
    for s in env.slots(y):
        env.push(t + len(env.slots(a)) // 2 + 1, y, s)
    t += len(env.slots(a)) // 2 + 4
    env.flush_push = [(env.slots(z)[0] % 2, env.slots(z)[0], z, env.codeword())]
    env.report(t, a, trap=1, cause=C_FP, elem=3, flags=4)
    late = [env.alloc(env.uop("fma", vd=0, lmul=0)) for _ in range(3)]
    late += [env.alloc(env.uop("flushed")) for _ in range(3)]
    await env.wait_for(lambda: env.flushes, 200, "the flush")
    for k, r in enumerate((y, z)):
        env.report(env.cycle + 2 + k, r)  # during the restore: ignored
    await env.wait_for(lambda: all(env.rsp_of(r)[1] for r in late if r["tag"] is not None)
                       and env.rsp_of(a)[1], 600, "the trap and the FLUSHED responses")
    t_trap = env.check_rsp(a, ST_TRAP, C_FP, 3, label="trap")
    for r in (y, z):
        env.check_rsp(r, ST_FLUSHED, label="younger with a report during the restore")
    for r in late:
        if r["tag"] is not None:
            env.check_rsp(r, ST_FLUSHED, label="allocated during the trap sequence")
    live = env.pushed[n0:]
    env.check(any(p[2] == env.slots(z)[0] for p in live), "the flush-cycle push was not made")
    if t_trap is not None and env.flushes:
        env.check_restore(live, env.flushes[0], t_trap, "trap with a flush-cycle push")
    clr = env.alloc(env.uop("clrtrap"))
    await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
    # machine check: no rollback
    env.restores.clear()
    m = env.alloc(env.uop("fma", vd=8, lmul=1, trap_en=4))
    await env.wait_allocated(m)
    n1 = len(env.pushed)
    t = env.cycle + 2
    for k, s in enumerate(env.slots(m)):
        env.push(t + k // 2, m, s)
    env.report(t + 6, m, mcheck=1, cause=C_ECC_UE)
    await env.wait_for(lambda: env.rsp_of(m)[1] is not None, 300, "the MCHECK response")
    t_m = env.check_rsp(m, ST_MCHECK, C_ECC_UE, label="machine check")
    env.check_restore_mcheck(env.pushed[n1:], [], 0, t_m or 0, "machine check")
    env.check(all(x[0] < (t_m or 0) for x in env.restores),
              "machine check: a restore write at or after the MCHECK response")
    clr = env.alloc(env.uop("clrtrap"))
    await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
    # watchdog: the head completes MCHECK WATCHDOG whatever it reports later
    env.restores.clear()
    w = env.alloc(env.uop("load", vd=4, lmul=1))
    await env.wait_allocated(w)
    n2 = len(env.pushed)
    t = env.cycle + 2
    for k, s in enumerate(env.slots(w)):
        env.push(t + k // 2, w, s)
    env.wdog.add(t + 8)  # the load never reports (its data does not come)
    await env.wait_for(lambda: env.rsp_of(w)[1] is not None, 300, "the watchdog MCHECK")
    await env.cycles(40)
    t_w = env.check_rsp(w, ST_MCHECK, C_WATCHDOG, label="watchdog")
    env.check_restore_mcheck(env.pushed[n2:], [], 0, t_w or 0, "watchdog")
    env.check(all(x[0] < (t_w or 0) for x in env.restores),
              "watchdog: a restore write at or after the MCHECK response")
    env.finish("commit_hb_flush")
