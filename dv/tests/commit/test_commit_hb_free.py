"""Entries freed at commit (commit chapter, History buffer: save decision,
reservation, freeing). A long stream of FMAs (trap enable or not, LMUL 1 to
8) and loads, each pushing one entry per destination beat when its save bit
is predicted and reporting OK after a random delay: the buffer never stalls
issue for good (every instruction allocates and commits OK), nothing is
restored, and the save bit of every allocation is the bench's prediction
(exp_save): the instruction may trap (a load, or an FMA with a trap
enable), or the completion queue holds an entry in the allocation cycle
(any older instruction may take a machine check; an entry retiring in that
cycle counts). The pushes follow the predicted bit where the design's
agrees (the writeback network pushes on the design's bit; a disagreement is
already an error). At the end an instruction traps: only its own entries
are restored, none of the committed instructions'. Before some
non-trapping FMAs the bench waits for the older may-trap instructions'
reports (the queue still holds entries: save 1) or, half the time, for
every older response (the queue is empty: save 0), so that both save
values occur; the test fails when one of them never does."""

import cocotb

from hb_env import C_LOAD_SLVERR, ST_OK, ST_TRAP, HbEnv


@cocotb.test()
async def commit_hb_free(dut):
    env = HbEnv(dut, seed=53)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    recs = []
    n_save = [0, 0]  # allocations predicted save 0 / save 1
    for k in range(300):
        kind = rng.choice(("fma", "fma", "load"))
        lm = rng.randrange(4)
        en = rng.choice((0, 0, 4)) if kind == "fma" else 0
        if kind == "fma" and not en and rng.random() < 0.3:
            # let the older may-trap instructions report first (and, half the
            # time, the whole queue drain) so that save 0 is exercised too
            drain = rng.random() < 0.5
            await env.wait_for(lambda: all(
                env.rsp_of(o)[1] is not None if drain else
                (not o["may"] or "report_cycle" in o) for o in recs), 500,
                "the older instructions' reports")
        r = env.alloc(env.uop(kind, vd=8 * rng.randrange(4), lmul=lm, trap_en=en))
        r["may"] = kind == "load" or bool(en)
        if not await env.wait_allocated(r, limit=500):
            break
        recs.append(r)
        saves = env.check_save(r, f"uop {k} ({kind}, trap enable {en})")
        if r["exp_save"] is not None:
            n_save[r["exp_save"]] += 1
        t = env.cycle + rng.randint(1, 6)
        if saves:
            for s in env.slots(r):
                env.push(t + rng.randint(0, 3), r, s)
            t += len(env.slots(r))
        env.report(t + rng.randint(1, 10), r)
    await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in recs), 3000,
                       "the stream's responses")
    for r in recs:
        env.check_rsp(r, ST_OK, label="stream")
    env.check(not env.restores, f"{len(env.restores)} restore writes without a trap")
    env.check(len(recs) == 300, f"only {len(recs)} of 300 instructions allocated")
    dut._log.info("commit_hb_free: save predicted 0 for %d and 1 for %d allocations, "
                  "unpredicted %d", n_save[0], n_save[1], sum(1 for r in recs
                                                               if r["exp_save"] is None))
    env.check(min(n_save) > 0, f"the stream lacks one save value ({n_save})")
    n0 = len(env.pushed)
    x = env.alloc(env.uop("load", vd=16, lmul=1))
    await env.wait_allocated(x)
    t = env.cycle + 2
    for k, s in enumerate(env.slots(x)):
        env.push(t + k // 2, x, s)
    env.report(t + 5, x, trap=1, cause=C_LOAD_SLVERR, elem=1)
    await env.wait_for(lambda: env.rsp_of(x)[1] is not None, 300, "the trap response")
    t_trap = env.check_rsp(x, ST_TRAP, C_LOAD_SLVERR, 1, label="final trap")
    if t_trap is not None:
        env.check_restore(env.pushed[n0:], 0, t_trap, "final trap after the stream")
    env.finish("commit_hb_free")
