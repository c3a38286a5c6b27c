"""A machine check restores the younger instructions (commit chapter, Trap
sequence, History buffer: save decision and restore, Machine checks).

Each round: an older instruction O (trap-enabled FMA) saves, commits and is
freed; then a head M (an FMA without a trap enable, allocated into the empty
queue, or a load) and three younger instructions behind it (FMAs without
trap enables and a load, random LMUL) are allocated back to back. Expected
save bits (the bench's rule): M 1 only if it may trap, every younger one 1
(the queue holds M). Every saving instruction pushes all its destination
beats, interleaved at random; the younger ones report OK, and then M takes
a machine check: a report with the mcheck bit (cause RESIDUE or ECC_UE) or
a watchdog expiry while it is at the head (M never reports). In some rounds
the last younger beat is pushed in the ctl.flush cycle (a write granted the
cycle before the flush) and one younger report comes during the restore
(ignored). Expected: one ctl.flush; M completes MCHECK with its cause
(element and flags 0), the younger ones FLUSHED; between the flush and the
MCHECK response, per bank, the restore writes are every younger entry in
reverse push order, with M's own entries in their place or left out (M's
destination is unspecified) and none of O's. In the last rounds one
younger pushed word holds an uncorrectable lane word: hb_ue reports it
once and the response stays MCHECK with M's cause. Each round ends with
CLRTRAP."""

import cocotb

from hb_env import C_ECC_UE, C_RESIDUE, C_WATCHDOG, ST_FLUSHED, ST_MCHECK, ST_OK, HbEnv

ROUNDS = 9
HOW = ("residue", "watchdog", "ecc")


@cocotb.test()
async def commit_hb_mcheck(dut):
    env = HbEnv(dut, seed=67)
    await env.start()
    await env.cycles(5)
    for rnd in range(ROUNDS):
        rng = env.rng
        how = HOW[rnd % len(HOW)]
        label = f"round {rnd} ({how})"
        o = env.alloc(env.uop("fma", vd=4, lmul=rng.randrange(2), trap_en=1))
        await env.wait_allocated(o)
        o_save = env.check_save(o, label + ", older O")
        t = env.cycle + 2
        for k, s in enumerate(env.slots(o) if o_save else []):
            env.push(t + k // 2, o, s)
        env.report(t + len(env.slots(o)), o)
        await env.wait_for(lambda: env.rsp_of(o)[1] is not None, 200, "O's commit")
        env.check_rsp(o, ST_OK, label=label)
        await env.cycles(3)
        n0 = len(env.pushed)
        m_kind = "load" if rnd % 2 else "fma"
        m = env.alloc(env.uop(m_kind, vd=8, lmul=rng.randrange(3)))
        ys = [env.alloc(env.uop("fma", vd=16, lmul=rng.randrange(3))),
              env.alloc(env.uop("load", vd=24, lmul=rng.randrange(2))),
              env.alloc(env.uop("fma", vd=28, lmul=rng.randrange(2)))]
        for r in [m] + ys:
            await env.wait_allocated(r)
        m_save = env.check_save(m, label + ", head M")
        y_save = [env.check_save(y, label + ", younger") for y in ys]
        env.check(all(y["exp_save"] == 1 for y in ys),
                  f"{label}: bench error: a younger instruction not predicted to save")
        late = rnd % 3 == 1  # the last younger beat in the flush cycle
        bad = rnd >= ROUNDS - 3  # one uncorrectable younger word
        work = [(m, s) for s in (env.slots(m) if m_save else [])]
        for y, sv in zip(ys, y_save):
            work += [(y, s) for s in (env.slots(y) if sv else [])]
        flush_one = None
        if late and y_save[2]:
            flush_one = (ys[2], env.slots(ys[2])[-1])
            work.remove(flush_one)
        rng.shuffle(work)
        theirs = [k for k, (r, _) in enumerate(work) if r is not m]
        bad_at = rng.choice(theirs) if bad and theirs else None
        t = env.cycle + 2
        for k, (r, s) in enumerate(work):
            word = env.codeword(bad_lane=rng.randrange(env.nl)) if k == bad_at else None
            env.push(t + k // 2, r, s, word)
        t += len(work) // 2 + 3
        for k, y in enumerate(ys):
            if not (late and k == 2):
                env.report(t + k, y)
        if flush_one is not None:
            y, s = flush_one
            env.flush_push = [(s % 2, s, y, env.codeword())]
        t += 4
        if how == "watchdog":
            env.wdog.add(t)
            cause = C_WATCHDOG
        else:
            cause = C_RESIDUE if how == "residue" else C_ECC_UE
            env.report(t, m, mcheck=1, cause=cause)
        n_ue = len(env.hb_ue)
        n_fl = len(env.flushes)
        await env.wait_for(lambda: env.flushes[n_fl:], 200, "the flush")
        if late:
            env.report(env.cycle + 2, ys[2])  # during the restore: ignored
        await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in [m] + ys), 600,
                           "the MCHECK and FLUSHED responses")
        await env.cycles(10)
        t_rsp = env.check_rsp(m, ST_MCHECK, cause, 0, label=label)
        _, rm = env.rsp_of(m)
        env.check(rm is None or rm["flags"] == 0, f"{label}: MCHECK flags not zero")
        for y in ys:
            env.check_rsp(y, ST_FLUSHED, label=label)
        fl = env.flushes[n_fl:]
        env.check(len(fl) == 1, f"{label}: {len(fl)} flush pulses, expected 1")
        mine = env.pushed[n0:]
        if flush_one is not None:
            env.check(any(p[2] == flush_one[1] and p[0] in fl for p in mine),
                      f"{label}: bench error: the flush-cycle push was not made")
        if t_rsp is not None and fl:
            own = [p for p in mine if p[3] == m["tag"]]
            younger = [p for p in mine if p[3] != m["tag"]]
            env.check(younger, f"{label}: bench error: no younger entry pushed")
            env.check_restore_mcheck(own, younger, fl[0], t_rsp, label)
            keys = {(c, b, s) for c, b, s, _ in env.restores}
            dut._log.info("%s: %d younger and %d own entries pushed, %d restore writes", label,
                          len(younger), len(own), len(keys))
            stray = [x for x in env.restores if x[0] < fl[0] or x[0] >= t_rsp]
            env.check(not stray, f"{label}: {len(stray)} restore writes before the flush or "
                                 f"at or after the MCHECK response")
        n = len(env.hb_ue) - n_ue
        env.check(n == (1 if bad_at is not None else 0),
                  f"{label}: {n} hb_ue reports, expected {1 if bad_at is not None else 0}")
        env.restores.clear()
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
        await env.cycles(3)
    env.finish("commit_hb_mcheck")
