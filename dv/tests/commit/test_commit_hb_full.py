"""History buffer full (commit chapter, History buffer: reservation): issue
back-pressure, never overflow. LMUL-8 FMAs with a trap enable each reserve
LMUL x BPR / 2 entries per bank; HBD / that many fit, and the next one waits
while nothing commits. Then the buffer is held full although the queue has
room: the second instruction pushes its entries before the first, the first
commits (its entries are freed but stay behind the second's live ones), and
a new allocation must wait until the second commits too (the head passes
every freed entry). Last, a stream of FMAs without trap enables (nothing in
it may trap, none pushes): the first, allocated into the empty queue, gets
save bit 0; every one allocated while the queue holds an entry gets save 1
(any older instruction may take a machine check), one allocated into an
empty queue again gets 0 (the bench's rule, exp_save); all stream through
and commit OK (a queue of LMUL-8 reservations fits the buffer)."""

import cocotb

from hb_env import HbEnv


@cocotb.test()
async def commit_hb_full(dut):
    env = HbEnv(dut, seed=41)
    await env.start()
    await env.cycles(5)
    need = 8 * env.bpr // 2
    n = env.hbd // need
    recs = [env.alloc(env.uop("fma", vd=8 * (k % 4), lmul=3, trap_en=4)) for k in range(n)]
    for r in recs:
        await env.wait_allocated(r)
    extra = env.alloc(env.uop("fma", vd=0, lmul=3, trap_en=4))
    await env.cycles(40)
    env.check(extra["tag"] is None, f"allocation {n + 1} accepted with {n} LMUL-8 "
                                    f"reservations of {need} entries per bank (HBD {env.hbd})")
    env.check(all(r["save"] == 1 for r in recs), "an instruction with a trap enable has save 0")
    # the second instruction writes first, then the first
    t = env.cycle + 2
    for k, s in enumerate(env.slots(recs[1])):
        env.push(t + k // 2, recs[1], s)
    t += len(env.slots(recs[1]))
    for k, s in enumerate(env.slots(recs[0])):
        env.push(t + k // 2, recs[0], s)
    t += len(env.slots(recs[0])) + 2
    env.report(t, recs[0])
    await env.wait_for(lambda: env.rsp_of(recs[0])[1] is not None, 100, "first commit")
    await env.cycles(40)
    env.check(extra["tag"] is None,
              "allocation accepted while freed entries of the first instruction still sit "
              "behind the second's live entries (occ + resv + need > HBD)")
    env.report(env.cycle + 2, recs[1])
    await env.wait_for(lambda: extra["tag"] is not None, 60,
                       "the waiting allocation after the second commit")
    for r in recs[2:] + [extra]:
        env.report(env.cycle + 2 + r["n"], r)
    await env.wait_for(lambda: env.rsp_of(extra)[1] is not None, 200, "the last commit")
    for r in recs + [extra]:
        env.check_rsp(r, 0, label="full")
    env.check(not env.restores, f"{len(env.restores)} restore writes without a trap")
    # traps disabled, nothing that may trap: save 1 behind an older entry,
    # save 0 only into an empty queue
    await env.cycles(10)
    quiet = [env.alloc(env.uop("fma", vd=8 * (k % 4), lmul=3)) for k in range(3 * env.cq)]
    for k, r in enumerate(quiet):
        await env.wait_allocated(r, limit=400)
        env.report(env.cycle + 3, r)
    await env.wait_for(lambda: env.rsp_of(quiet[-1])[1] is not None, 400, "quiet stream")
    await env.cycles(10)
    alone = env.alloc(env.uop("fma", vd=0, lmul=3))
    await env.wait_allocated(alone)
    env.report(env.cycle + 3, alone)
    await env.wait_for(lambda: env.rsp_of(alone)[1] is not None, 100, "the last FMA")
    exp = []
    for r in quiet + [alone]:
        env.check_save(r, "quiet stream")
        exp.append(r["exp_save"])
        env.check_rsp(r, 0, label="quiet stream")
    dut._log.info("commit_hb_full: quiet stream save bits predicted %s", exp)
    env.check(exp[0] == 0 and exp[-1] == 0 and exp.count(1) > env.cq,
              f"bench error: the quiet stream lacks the intended save values ({exp})")
    env.finish("commit_hb_full")
