"""Restored uncorrectable words and their marks (commit chapter, History
buffer: save and restore; register file chapter: the reported-since-written
marks, ``hb.push_rep``).

Each round: an older instruction O (trap-enabled FMA) pushes its beats, one
word with an unmarked uncorrectable lane word, commits and is freed (its
entries are never restored, so never reported). Then a head H and three
younger instructions (FMAs without trap enables and a load, random LMUL)
push every destination beat, interleaved at random over both banks, and
the younger ones report OK. H is a trap-enabled FMA that reports a trap, or
a load that reports a machine check (cause ECC_UE or RESIDUE). The pushed
words carry uncorrectable lane words (two data bits flipped) on several
lanes and entries, each with or without its ``push_rep`` mark, as the
round's case asks:

- marked: every damaged lane word is marked (some clean lanes as well);
- unmarked: no damaged lane word is marked;
- mixed: the youngest entry of each bank (restored first) holds marked
  damaged lane words; in one bank the next entry holds the first unmarked
  one (in the main configuration on a lane above a marked damaged lane 0 of
  the same word) and older entries more unmarked ones;
- clean: no damaged word, marks on clean lane words.

A load head's own entries carry marked damage only (the old words its own
merge read found uncorrectable) and may or may not be restored (its
destination is unspecified). Expected, from the bench's own decode of every restore write
(SECDED reference) and the mark pushed with that slot and word: ``hb_ue``
reports exactly once in the round when a restored lane word is
uncorrectable and unmarked, never otherwise; its record has source ECC_UE
and, as lane, one of the unmarked damaged lane words of the earliest
restore cycle that holds one (the chapter names the first such word in
restore order; it fixes no order among the lane words and banks of one
cycle), and it comes after that cycle. A trap head completes MCHECK ECC_UE
(the trap's element) when any restored lane word is uncorrectable, marked
or not, and TRAP (cause FP) otherwise; a machine-check head keeps its
cause. The restore writes are checked as in the restore and machine-check
tests. Each round ends with CLRTRAP."""

import cocotb

from hb_env import (C_ECC_UE, C_FP, C_RESIDUE, FSRC_ECC_UE, ST_FLUSHED, ST_MCHECK, ST_OK,
                    ST_TRAP, UNIT_FMA, HbEnv)
from secded_ref import COLS, syndrome

CASES = ("marked", "unmarked", "mixed", "clean")
ROUNDS = 16
LANE_MASK = (1 << 72) - 1  # one raw lane word: 64 data and 8 check bits


def lane_ue(lw):
    """Uncorrectable status of a raw 72-bit lane word (common cells chapter,
    SECDED): a syndrome that is neither zero, a data column nor one bit."""
    s = syndrome(lw & ((1 << 64) - 1), lw >> 64)
    return s != 0 and s not in COLS and bin(s).count("1") != 1


def damage(env, case, work, head, rng):
    """Per push index k: (damaged lanes, marked lanes) for the round's case.
    work is the push list [(rec, slot)] in push order."""
    nl = env.nl
    full = (1 << nl) - 1
    plan = [(0, 0)] * len(work)
    idx = list(range(len(work)))
    own = [k for k in idx if work[k][0] is head]
    theirs = [k for k in idx if work[k][0] is not head]

    def lanes(n):
        return sum(1 << ln for ln in rng.sample(range(nl), min(n, nl)))

    if case == "clean":
        for k in rng.sample(idx, min(3, len(idx))):
            plan[k] = (0, lanes(rng.randrange(1, nl + 1)))
        return plan
    # a load head's own entries: marked damage only
    for k in own:
        if head["uop"]["unit"] != UNIT_FMA and rng.random() < 0.5:
            d = lanes(rng.randrange(1, nl + 1))
            plan[k] = (d, d)
    if case == "marked":
        for k in rng.sample(idx, min(4, len(idx))):
            d = lanes(rng.randrange(1, nl + 1))
            plan[k] = (d, d | (rng.getrandbits(nl) & full))
        return plan
    if case == "unmarked":
        pick = theirs if head["uop"]["unit"] != UNIT_FMA else idx
        for k in rng.sample(pick, min(3, len(pick))):
            d = lanes(rng.randrange(1, nl + 1))
            plan[k] = (d, rng.getrandbits(nl) & full & ~d)
        return plan
    # mixed: the last push of each bank (restored first) marked; in one bank
    # the youngest other entry that may hold unmarked damage holds, in the
    # main configuration, marked damage on lane 0 and unmarked damage on a
    # lane above it (the first unmarked word of the restore), and older
    # entries of that bank unmarked damage
    last = {}
    for k, (_, s) in enumerate(work):
        last[s % 2] = k
    for k in last.values():
        d = lanes(rng.randrange(1, nl + 1))
        plan[k] = (d, d)
    free = [k for k in idx if k not in last.values() and
            (work[k][0] is not head or head["uop"]["unit"] == UNIT_FMA)]
    bank = rng.choice(sorted({work[k][1] % 2 for k in free}))
    mine = [k for k in free if work[k][1] % 2 == bank]
    first = mine[-1]
    if nl > 1:
        plan[first] = (1 | 1 << rng.randrange(1, nl), 1)
    else:
        plan[first] = (1, 0)
    for k in rng.sample(mine[:-1], min(2, len(mine) - 1)):
        plan[k] = (lanes(rng.randrange(1, nl + 1)), 0)
    return plan


@cocotb.test()
async def commit_hb_rep(dut):
    env = HbEnv(dut, seed=71)
    await env.start()
    await env.cycles(5)
    rng = env.rng
    for rnd in range(ROUNDS):
        case = CASES[rnd % len(CASES)]
        trap_head = (rnd // len(CASES)) % 2 == 0
        label = f"round {rnd} ({case}, {'trap' if trap_head else 'machine-check'} head)"
        # O: committed, freed, its damaged word never restored
        o = env.alloc(env.uop("fma", vd=4, lmul=rng.randrange(2), trap_en=1))
        await env.wait_allocated(o)
        o_save = env.check_save(o, label + ", older O")
        t = env.cycle + 2
        for k, s in enumerate(env.slots(o) if o_save else []):
            env.push(t + k // 2, o, s, env.codeword(bad_lane=rng.randrange(env.nl)) if k == 0
                     else None)
        env.report(t + len(env.slots(o)), o)
        await env.wait_for(lambda: env.rsp_of(o)[1] is not None, 200, "O's commit")
        env.check_rsp(o, ST_OK, label=label)
        await env.cycles(3)
        n0 = len(env.pushed)
        n_ue0 = len(env.hb_ue_info)
        n_fl = len(env.flushes)
        if trap_head:
            h = env.alloc(env.uop("fma", vd=8, lmul=rng.randrange(3), trap_en=4))
        else:
            h = env.alloc(env.uop("load", vd=8, lmul=rng.randrange(3)))
        ys = [env.alloc(env.uop("fma", vd=16, lmul=rng.randrange(3))),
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
        plan = damage(env, case, work, h, rng)
        t = env.cycle + 2
        for k, ((r, s), (dmg, mark)) in enumerate(zip(work, plan)):
            word = env.codeword(bad_lanes=[ln for ln in range(env.nl) if dmg >> ln & 1])
            env.push(t + k // 2, r, s, word, rep=mark)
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
        mine = env.pushed[n0:]
        if t_rsp is not None and fl:
            if trap_head:
                env.check_restore(mine, fl[0], t_rsp, label)
            else:
                own = [p for p in mine if p[3] == h["tag"]]
                younger = [p for p in mine if p[3] != h["tag"]]
                env.check_restore_mcheck(own, younger, fl[0], t_rsp, label)
        # the bench's model of the restore's report and status
        wins = [x for x in env.restores if fl and x[0] >= fl[0]]
        any_ue = False
        first = None    # (cycle, set of unmarked damaged lanes)
        for c, b, s, w in sorted(wins):
            rep = env.push_rep.get((s, w))
            if not env.check(rep is not None, f"{label}: restore write of slot {s} in cycle "
                                              f"{c} is no word pushed"):
                continue
            ue = [ln for ln in range(env.nl) if lane_ue(w >> (72 * ln) & LANE_MASK)]
            any_ue = any_ue or bool(ue)
            unmarked = {ln for ln in ue if not rep >> ln & 1}
            if unmarked:
                if first is None:
                    first = (c, set(unmarked))
                elif first[0] == c:
                    first[1].update(unmarked)
        got = env.hb_ue_info[n_ue0:]
        exp_n = 1 if first is not None else 0
        env.check(len(got) == exp_n,
                  f"{label}: {len(got)} hb_ue reports (cycles {[g[0] for g in got]}), expected "
                  f"{exp_n}")
        if first is not None and got:
            c, src, lane = got[0]
            env.check(src == FSRC_ECC_UE, f"{label}: hb_ue source {src}, expected ECC_UE")
            env.check(c > first[0], f"{label}: hb_ue in cycle {c}, before or with the first "
                                    f"unmarked uncorrectable restore write (cycle {first[0]})")
            env.check(lane in first[1],
                      f"{label}: hb_ue lane {lane}, expected one of {sorted(first[1])} (the "
                      f"unmarked uncorrectable lane words restored in cycle {first[0]})")
        if trap_head:
            if any_ue:
                env.check_rsp(h, ST_MCHECK, C_ECC_UE, elem, label=label)
            else:
                env.check_rsp(h, ST_TRAP, C_FP, elem, label=label)
        else:
            env.check_rsp(h, ST_MCHECK, mc_cause, 0, label=label)
        # the case is what the round meant to test
        if case == "clean":
            env.check(not any_ue, f"{label}: bench error: a damaged word restored")
        elif case == "marked":
            env.check(any_ue and first is None, f"{label}: bench error: no marked damage alone")
        else:
            env.check(first is not None, f"{label}: bench error: no unmarked damage restored")
        dut._log.info("%s: %d entries pushed, %d restore writes, damaged restored %d, first "
                      "unmarked %s, hb_ue %s", label, len(mine), len(wins), int(any_ue), first,
                      got)
        env.restores.clear()
        clr = env.alloc(env.uop("clrtrap"))
        await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
        await env.cycles(3)
    env.finish("commit_hb_rep")
