"""Watchdog machine check with a late unit report (commit chapter, Machine
checks; programming model, Machine checks and Responses). The watchdog
pulses while a load is at the head of the completion queue; one or two
cycles later, before the trap sequence ends, the load's unit reports a trap
with cause LOAD_SLVERR, a nonzero element and flags. The programming model:
a command that has issued completes MCHECK with cause WATCHDOG whatever its
unit reports later; the commit chapter: the watchdog's MCHECK response has
zero flags and element. Each case ends with CLRTRAP."""

import cocotb

from hb_env import C_LOAD_SLVERR, C_WATCHDOG, ST_MCHECK, HbEnv

ELEM = 5
FLAGS = 0x3


@cocotb.test()
async def commit_wdog_report(dut):
    env = HbEnv(dut, seed=53)
    await env.start()
    await env.cycles(5)
    for delay in (1, 2):
        w = env.alloc(env.uop("load", vd=4, lmul=1))
        await env.wait_allocated(w)
        t = env.cycle + 2
        for k, s in enumerate(env.slots(w)):
            env.push(t + k // 2, w, s)
        env.wdog.add(t + 8)
        env.report(t + 8 + delay, w, trap=1, cause=C_LOAD_SLVERR, elem=ELEM, flags=FLAGS)
        await env.wait_for(lambda: env.rsp_of(w)[1] is not None, 300,
                           f"the watchdog MCHECK (report {delay} cycles after the expiry)")
        env.check_rsp(w, ST_MCHECK, C_WATCHDOG, 0,
                      label=f"watchdog with a report {delay} cycles later")
        _, r = env.rsp_of(w)
        if r is not None:
            env.check(r.get("flags", 0) == 0,
                      f"watchdog with a report {delay} cycles later: flags {r.get('flags')}, "
                      f"expected 0")
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
    env.finish("commit_wdog_report")
