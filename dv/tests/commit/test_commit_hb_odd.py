"""Odd-beat reservations (commit chapter, History buffer: reservation). A
destination group starts on an even slot, so an instruction with hb_save
and an odd dst_beats reserves ceil(dst_beats / 2) entries in bank 0 and
floor(dst_beats / 2) in bank 1; an allocation waits while, in some bank,
occ + resv + need is above HBD.

Bank 1 is filled first with entries that stay in its occupancy: a load Y
pushes one bank-1 beat before the older LMUL-8 FMAs X push all theirs; the
X commit, and their freed bank-1 entries stay behind Y's live one. Then
trap-enabled FMAs with odd dst_beats (all save) are offered one at a time;
for each the bench computes, from the rule alone, whether it fits (both
banks and the queue) and checks that it is accepted or that it waits. The
sequences end with bank 1 exactly full and one allocation that must wait
for bank 1 only (a bank-1 reservation of the ceiling would make an earlier
one wait). Every accepted instruction pushes all its beats (bank 0 gets the
extra one). When Y commits, the head passes the freed entries and the
waiting allocation is accepted; all commit OK with no restore. Last, a load
with three destination beats traps: its two bank-0 and one bank-1 entries
are restored youngest-first."""

import cocotb

from hb_env import C_LOAD_SLVERR, NB, ST_OK, ST_TRAP, HbEnv

# Per configuration: number of LMUL-8 FMAs X that fill bank 1 behind Y, and
# the odd dst_beats of the trap-enabled FMAs offered after them.
PLAN = {0: (4, [15] * 13 + [9, 3]),   # bank 1: 33 + 13 x 7 + 4 = 128, then +1
        1: (3, [13, 3, 3])}            # bank 1: 25 + 6 + 1 = 32, then +1


def share(d):
    """Entries per bank of a group of d beats starting on an even slot."""
    return [(d + 1) // 2, d // 2]


@cocotb.test()
async def commit_hb_odd(dut):
    env = HbEnv(dut, seed=61)
    await env.start()
    await env.cycles(5)
    nx, odds = PLAN[env.config]
    lmul8 = 8 * env.bpr
    xs = [env.alloc(env.uop("fma", vd=8 * (k % 4), lmul=3, trap_en=4)) for k in range(nx)]
    y = env.alloc(env.uop("load", vd=1, lmul=0))
    for r in xs + [y]:
        await env.wait_allocated(r)
    # Y's bank-1 beat first, then every beat of the X; the X commit
    t = env.cycle + 2
    env.push(t, y, env.slots(y)[1])
    t += 1
    for x in xs:
        for k, s in enumerate(env.slots(x)):
            env.push(t + k // 2, x, s)
        t += lmul8 // 2
    for x in xs:
        env.report(t + 2, x)
    await env.wait_for(lambda: all(env.rsp_of(x)[1] is not None for x in xs), 300,
                       "the X commits")
    await env.cycles(6)
    # the rule's totals per bank (occ + resv) and the queue's use
    tot = [1, 1 + nx * lmul8 // 2]  # Y's bank-0 reservation; Y's and the X's bank-1 entries
    used = 1
    recs = []
    held = None
    for k, d in enumerate(odds):
        u = env.uop("fma", vd=8 * (k % 4), lmul=3, trap_en=4)
        u["dst_beats"] = d
        r = env.alloc(u)
        need = share(d)
        fits = used < env.cq and all(tot[b] + need[b] <= env.hbd for b in range(NB))
        if fits:
            if not env.check(await env.wait_allocated(r, limit=40),
                             f"odd allocation {k} (dst_beats {d}, need {need}) waits with "
                             f"occ + resv {tot} of {env.hbd} per bank"):
                held = r
                break
            tot = [tot[b] + need[b] for b in range(NB)]
            used += 1
            recs.append(r)
            t = env.cycle + 2
            for j, s in enumerate(env.slots(r)):
                env.push(t + j // 2, r, s)
        else:
            await env.cycles(40)
            env.check(r["tag"] is None,
                      f"odd allocation {k} (dst_beats {d}, need {need}) accepted with occ + "
                      f"resv {tot} of {env.hbd} per bank")
            held = r
            break
    env.check(held is not None, "the sequence ended without a waiting allocation")
    env.check(len(recs) == len(odds) - 1,
              f"{len(recs)} of the {len(odds) - 1} odd allocations that fit were accepted")
    if len(recs) == len(odds) - 1:
        env.check(tot[1] == env.hbd, f"bench error: bank 1 at {tot[1]} of {env.hbd} before "
                                     f"the last allocation")
    # Y writes its bank-0 beat and commits: the head passes the freed entries
    env.push(env.cycle + 2, y, env.slots(y)[0])
    env.report(env.cycle + 4, y)
    if held is not None:
        await env.wait_for(lambda: held["tag"] is not None, 80,
                           "the waiting allocation after Y's commit")
        if held["tag"] is not None and all(r is not held for r in recs):
            recs.append(held)
            t = env.cycle + 2
            for j, s in enumerate(env.slots(held)):
                env.push(t + j // 2, held, s)
    for r in recs:
        env.report(env.cycle + 4 + len(env.slots(r)), r)
    await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in recs), 600,
                       "the odd allocations' commits")
    for r in xs + [y] + recs:
        env.check_rsp(r, ST_OK, label="odd")
    env.check(all(r["save"] == 1 for r in xs + [y] + recs),
              "an instruction that may trap, or is younger than one, has save 0")
    env.check(not env.restores, f"{len(env.restores)} restore writes without a trap")
    # a trapping load with three beats: two bank-0 entries and one bank-1 entry
    n0 = len(env.pushed)
    u = env.uop("load", vd=2, lmul=1)
    u["dst_beats"] = 3
    z = env.alloc(u)
    await env.wait_allocated(z)
    t = env.cycle + 2
    for j, s in enumerate(env.slots(z)):
        env.push(t + j, z, s)
    env.report(t + 5, z, trap=1, cause=C_LOAD_SLVERR, elem=2)
    await env.wait_for(lambda: env.rsp_of(z)[1] is not None, 300, "the trap response")
    t_trap = env.check_rsp(z, ST_TRAP, C_LOAD_SLVERR, 2, label="odd trap")
    mine = env.pushed[n0:]
    env.check([sum(1 for p in mine if p[1] == b) for b in range(NB)] == share(3),
              f"bench error: the three-beat load pushed {len(mine)} entries")
    if t_trap is not None:
        env.check_restore(mine, 0, t_trap, "three-beat load trap")
    env.finish("commit_hb_odd")
