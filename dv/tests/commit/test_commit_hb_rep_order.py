"""The restore's report over several entries and both banks (commit chapter,
History buffer: restore; Machine checks).

Each round: an older instruction O (trap-enabled FMA) saves, pushes a word
with an unmarked uncorrectable lane word, commits and is freed (never
restored). Then a head H, a younger FMA Y1 with H's destination (every slot
of H saved twice, the older save pushed first), a younger load and a
younger FMA (random LMUL) push every destination beat, interleaved at random
over both banks. H is a trap-enabled FMA that reports an FP trap, or a load
that reports a machine check (cause ECC_UE or RESIDUE). Per entry the round
plans its uncorrectable lane words and how each lane is marked or left
unmarked, through the saving write's lane enable and mark (``push_we``,
``push_rep``) and the ``rst_rep`` the bench answers for its restore write:

- first: in one bank, the entries restored before a chosen one hold marked
  damage or none, the chosen one an unmarked damaged lane word (with marked
  ones beside it in some rounds), older entries anything; in the other bank
  the entries restored before the chosen position hold marked damage or
  none, the rest anything;
- marked: damage on several entries of both banks, every damaged lane word
  marked;
- clean: no damage, random marks.

A load head's own entries hold marked damage or none (its destination is
unspecified: they may or may not be restored). Expected, from the bench's
model (hb_model: live entries, youngest first per bank; per lane marked as
``we ? rep : rst_rep``): the restore writes; in every restore write cycle
hb.rst_mark_we and hb.rst_mark equal the entry's lane enables and mark (the
marks the VRF puts back); one hb_ue report exactly when an unmarked
uncorrectable lane word is restored, two cycles after the earliest restore
cycle that holds one, naming one of that cycle's (the chapter fixes no order
within a cycle), none otherwise; a trap head completes MCHECK ECC_UE (the
trap's element) when any restored lane word is uncorrectable, marked or not,
and TRAP otherwise; a machine-check head keeps its cause. Each round ends
with CLRTRAP."""

import cocotb

from hb_env import (C_ECC_UE, C_FP, C_RESIDUE, ST_FLUSHED, ST_MCHECK, ST_OK, ST_TRAP,
                    UNIT_FMA, HbEnv)
from hb_model import (HbModel, ScriptedRep, age_order, check_report, decide, match_restore,
                      plan_marks)

CASES = ("first", "marked", "first", "clean")
ROUNDS = 16


def lanes(rng, nl, lo=1):
    return sum(1 << ln for ln in rng.sample(range(nl), rng.randrange(lo, nl + 1)))


def plan(env, case, work, head, rng):
    """Per push index: (damaged lanes, unmarked ones among them)."""
    nl = env.nl
    out = [(0, 0)] * len(work)
    if case == "clean":
        return out
    own_ok = head["uop"]["unit"] == UNIT_FMA  # a load head's own entries: marked only
    order = {b: [k for k in range(len(work)) if work[k][1] % 2 == b][::-1] for b in (0, 1)}
    if case == "marked":
        theirs = [k for k in range(len(work)) if work[k][0] is not head]
        for k in rng.sample(range(len(work)), min(4, len(work))) + [rng.choice(theirs)]:
            out[k] = (lanes(rng, nl), 0)
        return out
    cand = [(b, p) for b in (0, 1) for p, k in enumerate(order[b])
            if own_ok or work[k][0] is not head]
    bank, p = rng.choice(cand)
    for b in (0, 1):
        for q, k in enumerate(order[b]):
            mine_ok = own_ok or work[k][0] is not head
            if b == bank and q == p:
                d = lanes(rng, nl)
                o = lanes(rng, nl) & d or d & -d
                out[k] = (d, o)
            elif q < p or not mine_ok:
                out[k] = (lanes(rng, nl), 0) if rng.random() < 0.6 else (0, 0)
            elif rng.random() < 0.5:
                d = lanes(rng, nl)
                out[k] = (d, d & rng.getrandbits(nl))
    return out


@cocotb.test()
async def commit_hb_rep_order(dut):
    env = HbEnv(dut, seed=89)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    model = HbModel(env.nl)
    script = ScriptedRep(env)
    env.rst_rep_fn = script
    for rnd in range(ROUNDS):
        case = CASES[rnd % len(CASES)]
        trap_head = (rnd // len(CASES)) % 2 == 0
        label = f"round {rnd} ({case}, {'trap' if trap_head else 'machine-check'} head)"
        o = env.alloc(env.uop("fma", vd=4, lmul=rng.randrange(2), trap_en=1))
        await env.wait_allocated(o)
        o_save = env.check_save(o, label + ", older O")
        t = env.cycle + 2
        for k, s in enumerate(env.slots(o) if o_save else []):
            env.push(t + k // 2, o, s, env.codeword(bad_lane=rng.randrange(env.nl)) if k == 0
                     else None, rep=0, we=rng.getrandbits(env.nl))
        env.report(t + len(env.slots(o)), o)
        await env.wait_for(lambda: env.rsp_of(o)[1] is not None, 200, "O's commit")
        env.check_rsp(o, ST_OK, label=label)
        model.sync(env)
        model.free(o)
        await env.cycles(3)
        n_ue0 = len(env.hb_ue_info)
        n_fl = len(env.flushes)
        lm = rng.randrange(3)
        if trap_head:
            h = env.alloc(env.uop("fma", vd=8, lmul=lm, trap_en=4))
        else:
            h = env.alloc(env.uop("load", vd=8, lmul=lm))
        ys = [env.alloc(env.uop("fma", vd=8, lmul=lm)),
              env.alloc(env.uop("load", vd=24, lmul=rng.randrange(2))),
              env.alloc(env.uop("fma", vd=28, lmul=rng.randrange(2)))]
        for r in [h] + ys:
            await env.wait_allocated(r)
        saves = [env.check_save(r, label) for r in [h] + ys]
        env.check(all(saves), f"{label}: save bits {saves}, expected all 1")
        work = []
        for r, sv in zip([h] + ys, saves):
            work += [(r, s) for s in (env.slots(r) if sv else [])]
        rng.shuffle(work)
        work = age_order(work)
        pl = plan(env, case, work, h, rng)
        t = env.cycle + 2
        for k, ((r, s), (dmg, opn)) in enumerate(zip(work, pl)):
            we, rep, rst = plan_marks(rng, env.nl, dmg, opn)
            word = env.codeword(bad_lanes=[ln for ln in range(env.nl) if dmg >> ln & 1])
            script.set(s % 2, s, word, rst)
            env.push(t + k // 2, r, s, word, rep=rep, we=we)
        t += len(work) // 2 + 3
        for k, y in enumerate(ys):
            env.report(t + k, y)
        t += 4
        elem = rng.randrange(64)
        if trap_head:
            env.report(t, h, trap=1, cause=C_FP, elem=elem, flags=4)
        else:
            mc_cause = C_ECC_UE if rnd % 2 else C_RESIDUE
            env.report(t, h, mcheck=1, cause=mc_cause)
        await env.wait_for(lambda: env.flushes[n_fl:], 300, "the flush")
        await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in [h] + ys), 600,
                           "the head's and the FLUSHED responses")
        await env.cycles(10)
        fl = env.flushes[n_fl:]
        env.check(len(fl) == 1, f"{label}: {len(fl)} flush pulses, expected 1")
        for y in ys:
            env.check_rsp(y, ST_FLUSHED, label=label)
        t_rsp, _ = env.rsp_of(h)
        model.sync(env)
        any_ue, first = False, None
        if t_rsp is not None and fl:
            writes = match_restore(env, model, fl[0], t_rsp, label,
                                   optional=None if trap_head else h)
            any_ue, first = decide(env, writes, label)
            got = check_report(env, first, n_ue0, label)
            dut._log.info("%s: %d entries live, %d restore writes, damaged restored %d, "
                          "first unmarked %s, hb_ue %s", label,
                          sum(len(model.order(b)) for b in (0, 1)), len(writes), int(any_ue),
                          first, got)
        if trap_head:
            if any_ue:
                env.check_rsp(h, ST_MCHECK, C_ECC_UE, elem, label=label)
            else:
                env.check_rsp(h, ST_TRAP, C_FP, elem, label=label)
        else:
            env.check_rsp(h, ST_MCHECK, mc_cause, 0, label=label)
        # the round is what it meant to test
        if case == "clean":
            env.check(not any_ue, f"{label}: bench error: a damaged word restored")
        elif case == "marked":
            env.check(any_ue and first is None, f"{label}: bench error: no marked damage alone")
        else:
            env.check(first is not None, f"{label}: bench error: no unmarked damage restored")
        model.clear()
        env.restores.clear()
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
        await env.cycles(3)
    env.finish("commit_hb_rep_order")
