"""Random pushes, frees and restores against the bench's model of the
restore's report (commit chapter, History buffer: save decision, save,
freeing, restore; Trap sequence; Machine checks).

Each episode allocates one to five instructions back to back into the
empty queue (at most the queue's depth; trap-enabled FMAs, FMAs without
trap enables, loads; random destinations, destinations shared between
instructions, random LMUL, within the buffer's depth so that nothing
waits). Every instruction that saves (the bench's save prediction, checked)
pushes every destination beat, interleaved at random over both banks (the
saves of one slot oldest writer first), with random lane enables
(``push_we``) and marks (``push_rep``); the words of none, a tenth or a
third of the entries (a rate per episode) hold uncorrectable lane words on
random lanes. In a quarter of the episodes all
commit OK (their entries are freed and never restored); otherwise one of
them takes a trap (an FMA with trap enables: FP; a load: LOAD_SLVERR) or a
machine check (a report with the mcheck bit, RESIDUE or ECC_UE; a watchdog
expiry when it is the oldest) after every push of the episode, the older
ones commit OK before it, the younger ones report OK or not at all. The
bench answers every restore write with ``rst_rep``: per planned entry a
random mask (with the damaged lanes marked or not at random through either
mark), or, in some episodes, the environment's record of the VRF's marks
(random at the episode's start; a save clears the lanes it wrote, a restore
write puts back its ``hb.rst_mark`` on the lanes ``hb.rst_mark_we`` and the
other lanes keep theirs, so a slot saved twice finds, on the lanes the
younger save wrote, the marks the younger restore put back).

Expected, from the model (hb_model: per entry slot, tag, word, lane enables
and mark; the live entries restored youngest first per bank; lane l marked
as ``we ? rep : rst_rep``): per bank exactly the live entries of the
trapping and younger instructions, none of a committed one's (a
machine-checked head's own entries in their place or left out);
hb.rst_mark_we and hb.rst_mark of every restore write (the entry's lane
enables and mark); one hb_ue report per restore exactly when an unmarked
uncorrectable lane word is restored, two cycles after the earliest restore
cycle holding one, naming one of that cycle's lanes; no hb_ue report
without a restore; the responses: older OK, a trap head MCHECK ECC_UE (its
element) when any restored lane word is uncorrectable and its trap
otherwise, a machine-check head its cause (element 0), the younger ones
FLUSHED. Each trap episode ends with CLRTRAP."""

import cocotb

from hb_env import (C_ECC_UE, C_FP, C_LOAD_SLVERR, C_RESIDUE, C_WATCHDOG, NB, ST_FLUSHED,
                    ST_MCHECK, ST_OK, ST_TRAP, UNIT_FMA, UNIT_LOAD, HbEnv)
from hb_model import (HbModel, ScriptedRep, age_order, check_report, decide, match_restore,
                      plan_marks)

EPISODES = {0: 1600, 1: 2400}


def prune(env, model):
    """Drop the records of finished episodes (every instruction has retired
    and responded, so none is held in a later allocation cycle)."""
    model.sync(env)
    env.allocs.clear()
    env.rsps.clear()
    env.restores.clear()
    env.pushed.clear()
    env.push_info.clear()
    env.push_rep.clear()
    env.push_we.clear()
    env.rst_marks.clear()
    model._n = 0


def pick(env, rng, n):
    """n uops that fit the buffer's depth per bank."""
    out = []
    need = [0] * NB
    for _ in range(n):
        kind = rng.choice(["fma_t", "fma", "load"])
        lm = rng.choice([0, 0, 1, 1, 2, 3] if env.config == 0 else [0, 0, 1, 2])
        regs = 1 << lm
        vd = rng.randrange(32 // regs) * regs
        beats = regs * env.bpr
        add = [(beats + 1) // 2, beats // 2]
        if any(need[b] + add[b] > env.hbd for b in range(NB)):
            break
        need = [need[b] + add[b] for b in range(NB)]
        if kind == "fma_t":
            u = env.uop("fma", vd=vd, lmul=lm, trap_en=rng.choice([1, 4, 16]))
        else:
            u = env.uop(kind, vd=vd, lmul=lm)
        out.append(u)
    return out


@cocotb.test()
async def commit_hb_rep_random(dut):
    env = HbEnv(dut, seed=97)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    model = HbModel(env.nl)
    script = ScriptedRep(env)
    stats = dict(trap=0, trap_clean=0, mcheck=0, ok=0, writes=0, reports=0, ue=0,
                 marked_only=0)
    for ep in range(EPISODES[env.config]):
        mode = "vrf" if ep % 4 == 3 else "script"
        env.rst_rep_fn = None if mode == "vrf" else script
        script.plan.clear()
        if mode == "vrf":
            # the marks that reads before the episode left
            env.vrf_rep = {s: rng.getrandbits(env.nl) for s in range(32 * env.bpr)}
        p_dmg = rng.choice([0.0, 0.1, 0.35, 0.35])
        n = rng.randint(1, min(5, env.cq))
        recs = [env.alloc(u) for u in pick(env, rng, n)]
        label = f"episode {ep} ({len(recs)} instructions, rst_rep {mode})"
        for r in recs:
            await env.wait_allocated(r)
        saves = [env.check_save(r, label) for r in recs]
        n_ue0 = len(env.hb_ue_info)
        n_fl = len(env.flushes)
        # pushes
        work = []
        for r, sv in zip(recs, saves):
            work += [(r, s) for s in (env.slots(r) if sv else [])]
        rng.shuffle(work)
        work = age_order(work)
        t = env.cycle + 2
        tk = t
        for k, (r, s) in enumerate(work):
            dmg = 0
            if rng.random() < p_dmg:
                dmg = sum(1 << ln for ln in range(env.nl) if rng.random() < 0.5) or (
                    1 << rng.randrange(env.nl))
            opn = dmg & rng.getrandbits(env.nl)
            we, rep, rst = plan_marks(rng, env.nl, dmg, opn)
            word = env.codeword(bad_lanes=[ln for ln in range(env.nl) if dmg >> ln & 1])
            script.set(s % 2, s, word, rst)
            # push times never decrease, so that the saves of a slot stay in order
            tk = max(tk, t + k // 2 + rng.randrange(2))
            env.push(tk, r, s, word, rep=rep, we=we)
        t_end = max([t] + [r.get("last_push", 0) for r in recs])
        # the episode's fate
        j = None if rng.random() < 0.25 else rng.randrange(len(recs))
        how = None
        for i, r in enumerate(recs):
            if j is None or i < j:
                env.report(r.get("last_push", t) + rng.randrange(6), r)
            elif i > j and rng.random() < 0.6:
                env.report(r.get("last_push", t) + rng.randrange(3), r)
        elem = rng.randrange(64)
        cause = None
        if j is not None:
            h = recs[j]
            u = h["uop"]
            at = t_end + 1 + rng.randrange(4)
            opts = ["residue", "ecc"] + (["watchdog"] if j == 0 else [])
            if u["unit"] == UNIT_FMA and u["trap_en"]:
                opts += ["trap"] * 3
            elif u["unit"] == UNIT_LOAD:
                opts += ["trap"] * 2
            how = rng.choice(opts)
            if how == "trap":
                cause = C_FP if u["unit"] == UNIT_FMA else C_LOAD_SLVERR
                env.report(at, h, trap=1, cause=cause, elem=elem, flags=4)
            elif how == "watchdog":
                env.wdog.add(at)
                cause = C_WATCHDOG
            else:
                cause = C_RESIDUE if how == "residue" else C_ECC_UE
                env.report(at, h, mcheck=1, cause=cause)
        label += f" ({how or 'all OK'}{'' if j is None else f' at {j}'})"
        await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in recs), 900,
                           f"{label}: the responses")
        await env.cycles(6)
        model.sync(env)
        fl = env.flushes[n_fl:]
        if j is None:
            for r in recs:
                env.check_rsp(r, ST_OK, label=label)
                model.free(r)
            env.check(not fl, f"{label}: {len(fl)} flush pulses without a trap")
            env.check(not env.restores, f"{label}: {len(env.restores)} restore writes "
                                        f"without a trap")
            env.check(len(env.hb_ue_info) == n_ue0,
                      f"{label}: {len(env.hb_ue_info) - n_ue0} hb_ue reports without a restore")
            stats["ok"] += 1
            prune(env, model)
            continue
        for r in recs[:j]:
            env.check_rsp(r, ST_OK, label=label)
            model.free(r)
        for r in recs[j + 1:]:
            env.check_rsp(r, ST_FLUSHED, label=label)
        env.check(len(fl) == 1, f"{label}: {len(fl)} flush pulses, expected 1")
        t_rsp, _ = env.rsp_of(h)
        any_ue, first = False, None
        if t_rsp is not None and fl:
            writes = match_restore(env, model, fl[0], t_rsp, label,
                                   optional=None if how == "trap" else h)
            stray = [x for x in env.restores if x[0] < fl[0] or x[0] >= t_rsp]
            env.check(not stray, f"{label}: {len(stray)} restore writes before the flush or "
                                 f"at or after the response")
            any_ue, first = decide(env, writes, label)
            check_report(env, first, n_ue0, label)
            stats["writes"] += len(writes)
        if how == "trap":
            stats["trap"] += 1
            if any_ue:
                env.check_rsp(h, ST_MCHECK, C_ECC_UE, elem, label=label)
            else:
                stats["trap_clean"] += 1
                env.check_rsp(h, ST_TRAP, cause, elem, label=label)
        else:
            stats["mcheck"] += 1
            env.check_rsp(h, ST_MCHECK, cause, 0, label=label)
        stats["ue"] += int(any_ue)
        stats["reports"] += int(first is not None)
        stats["marked_only"] += int(any_ue and first is None)
        model.clear()
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, f"{label}: CLRTRAP")
        await env.cycles(2)
        prune(env, model)
        if len(env.errors) > 20:
            break
    dut._log.info("random restores: %s", stats)
    # the run reached what it is for
    env.check(stats["reports"] >= 20 and stats["marked_only"] >= 10 and
              stats["trap_clean"] >= 10 and stats["mcheck"] >= 20 and stats["ok"] >= 20,
              f"bench error: too few cases reached: {stats}")
    env.finish("commit_hb_rep_random")
