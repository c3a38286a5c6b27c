"""Entries freed at commit (commit chapter, History buffer: save decision,
reservation, freeing). A long stream of FMAs (trap enable or not, LMUL 1 to
8) and loads, each pushing one entry per destination beat when its save bit
is set and reporting OK after a random delay: the buffer never stalls issue
for good (every instruction allocates and commits OK), nothing is restored,
and the save bit follows the rule where it is unambiguous (1 for an
instruction that may trap; 0 for a non-trapping FMA allocated into an empty
queue). At the end an instruction traps: only its own entries are restored,
none of the committed instructions'."""

import cocotb

from hb_env import C_LOAD_SLVERR, ST_OK, ST_TRAP, HbEnv


@cocotb.test()
async def commit_hb_free(dut):
    env = HbEnv(dut, seed=53)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    recs = []
    for k in range(300):
        kind = rng.choice(("fma", "fma", "load"))
        lm = rng.randrange(4)
        en = rng.choice((0, 0, 4)) if kind == "fma" else 0
        empty = all(env.rsp_of(r)[1] is not None for r in recs)
        r = env.alloc(env.uop(kind, vd=8 * rng.randrange(4), lmul=lm, trap_en=en))
        if not await env.wait_allocated(r, limit=500):
            break
        recs.append(r)
        may = kind == "load" or en
        if may:
            env.check(r["save"] == 1, f"uop {k} ({kind}, trap enable {en}) has save 0")
        elif empty and r["save"] != 0:
            env.error(f"uop {k} (FMA, no trap enable) allocated into an empty queue has "
                      f"save 1")
        t = env.cycle + rng.randint(1, 6)
        if r["save"]:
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
