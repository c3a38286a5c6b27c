"""Restore youngest-first (commit chapter, History buffer: save, freeing,
restore; Trap sequence). O commits before the trap: its entries are freed
and not restored. A (FMA, trap enable), B (load) and C (FMA without a trap
enable, saving because older instructions may trap) push their entries
interleaved; C and B complete OK, then A reports a trap. Expected: one
ctl.flush; per bank the restore writes are exactly the live entries of A, B
and C in reverse push order, with the slots and the raw words pushed; every
restore write comes before the TRAP response (cause, element from A's
report); B and C FLUSHED. Repeated with random sizes and push orders. Last, one
pushed word holds an uncorrectable lane word: the trap completes MCHECK with
cause ECC_UE and the trap's element, and hb_ue reports it once."""

import cocotb

from hb_env import C_ECC_UE, C_FP, ST_FLUSHED, ST_MCHECK, ST_OK, ST_TRAP, HbEnv


@cocotb.test()
async def commit_hb_restore(dut):
    env = HbEnv(dut, seed=43)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    for rnd in range(12):
        lm = rng.randrange(4)
        o = env.alloc(env.uop("fma", vd=0, lmul=lm, trap_en=1))
        a = env.alloc(env.uop("fma", vd=8, lmul=lm, trap_en=4))
        b = env.alloc(env.uop("load", vd=16, lmul=0))
        c = env.alloc(env.uop("fma", vd=24, lmul=0))
        for r in (o, a, b, c):
            await env.wait_allocated(r)
        env.check(all(r["save"] for r in (o, a, b, c)),
                  f"round {rnd}: save bits {[r['save'] for r in (o, a, b, c)]}, expected 1")
        t = env.cycle + 2
        for s in env.slots(o):
            env.push(t, o, s)
        env.report(t + len(env.slots(o)) + 1, o)
        await env.wait_for(lambda: env.rsp_of(o)[1] is not None, 100, "O's commit")
        n0 = len(env.pushed)
        work = [(a, s) for s in env.slots(a)] + [(b, s) for s in env.slots(b)] + [
            (c, s) for s in env.slots(c)]
        rng.shuffle(work)
        t = env.cycle + 2
        for k, (r, s) in enumerate(work):
            env.push(t + k // 2, r, s)
        t += len(work) // 2 + 3
        env.report(t, c)
        env.report(t + 1, b)
        elem = rng.randrange(64)
        env.report(t + 3, a, trap=1, cause=C_FP, elem=elem, flags=4)
        await env.wait_for(lambda: env.rsp_of(c)[1] is not None, 400, "the FLUSHED responses")
        live = env.pushed[n0:]
        t_trap = env.check_rsp(a, ST_TRAP, C_FP, elem, label=f"round {rnd}")
        env.check_rsp(o, ST_OK, label=f"round {rnd}")
        env.check_rsp(b, ST_FLUSHED, label=f"round {rnd}")
        env.check_rsp(c, ST_FLUSHED, label=f"round {rnd}")
        fl = [f for f in env.flushes if f > live[0][0]] if live else []
        env.check(len(fl) == 1, f"round {rnd}: {len(fl)} flush pulses, expected 1")
        if t_trap is not None and fl:
            env.check_restore(live, fl[0], t_trap, f"round {rnd}")
            late = [x for x in env.restores if x[0] >= t_trap]
            env.check(not late, f"round {rnd}: restore write at or after the TRAP response")
        env.restores.clear()
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 200, "CLRTRAP")
    # an uncorrectable saved word: MCHECK ECC_UE, reported once
    a = env.alloc(env.uop("fma", vd=8, lmul=1, trap_en=4))
    await env.wait_allocated(a)
    t = env.cycle + 2
    bad = env.rng.randrange(len(env.slots(a)))
    for k, s in enumerate(env.slots(a)):
        env.push(t + k // 2, a, s,
                 env.codeword(bad_lane=env.rng.randrange(env.nl)) if k == bad else None)
    n_ue = len(env.hb_ue)
    env.report(t + 6, a, trap=1, cause=C_FP, elem=9, flags=4)
    await env.wait_for(lambda: env.rsp_of(a)[1] is not None, 300, "the ECC_UE MCHECK")
    await env.cycles(10)
    env.check_rsp(a, ST_MCHECK, C_ECC_UE, 9, label="uncorrectable saved word")
    env.check(len(env.hb_ue) - n_ue == 1,
              f"uncorrectable saved word: {len(env.hb_ue) - n_ue} hb_ue reports, expected 1")
    env.finish("commit_hb_restore")
