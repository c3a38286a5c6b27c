"""One restore round of the history-buffer bench around one uncorrectable
lane word (commit chapter, History buffer: restore; Machine checks), shared
by the tests of the restore's report decision.

The writer W saves and pushes every destination beat: one entry of bank
``bank`` holds an uncorrectable word on lane ``lane`` alone (two data bits
flipped), saved with lane enable ``we`` and mark ``rep`` on that lane, and
the restore's ``rst_rep`` for that lane is ``rst``; every other lane and
entry is clean, with random lane enables (a beat wholly past VL is
written with none), marks and
``rst_rep``. The head is W itself (``head="trap"``: a trap-enabled FMA
alone in the queue, which reports an FP trap), or an FMA without trap
enables allocated into the empty queue (it saves nothing) that takes a
machine check (``head="mcheck"``: a RESIDUE report or a watchdog expiry),
with W a younger FMA. With ``last`` the damaged entry is its bank's oldest
(restored last) and its bank restores at least as many entries as the other
(``odd``: W has an odd number of beats, bank 0 one more), so that its
restore write is the restore's last.

Expected, from the bench's model (hb_model): the restore writes;
hb.rst_mark_we and hb.rst_mark (the entry's lane enables and mark); one
hb_ue report naming ``lane``, two cycles after the damaged entry's restore
write, exactly when the lane word is not marked (``we = 1``: rep clear;
``we = 0``: rst clear), none otherwise; the head completes MCHECK (a trap head:
cause ECC_UE with the trap's element, the restored word being uncorrectable;
a machine-check head: its own cause). Each round ends with CLRTRAP."""

from hb_env import C_ECC_UE, C_FP, C_RESIDUE, C_WATCHDOG, ST_FLUSHED, ST_MCHECK
from hb_model import HbModel, ScriptedRep, check_report, decide, match_restore


def setup(env):
    """The model and responder of a test of lane rounds."""
    env.rep_model = HbModel(env.nl)
    env.rep_script = ScriptedRep(env)
    env.rst_rep_fn = env.rep_script


async def lane_round(env, label, lane, bank, we, rep, rst, head="trap", last=False,
                     odd=False, mc="residue"):
    """One round; returns True when the round's restore was checked."""
    rng = env.rng
    model = env.rep_model
    vd = rng.choice([4, 8, 12])
    lm = rng.randrange(2)
    m = None
    if head == "trap":
        w = env.alloc(env.uop("fma", vd=vd, lmul=lm, trap_en=4))
        if odd:
            w["uop"]["dst_beats"] -= 1
        recs = [w]
    else:
        m = env.alloc(env.uop("fma", vd=2, lmul=0))
        w = env.alloc(env.uop("fma", vd=vd, lmul=lm))
        if odd:
            w["uop"]["dst_beats"] -= 1
        recs = [m, w]
    for r in recs:
        await env.wait_allocated(r)
    saves = [env.check_save(r, label) for r in recs]
    if m is not None:
        env.check(m["save"] == 0, f"{label}: bench error: the head saves")
    if not env.check(w["save"] == 1 and saves[-1], f"{label}: the writer has save 0"):
        return False
    n_fl = len(env.flushes)
    n_ue0 = len(env.hb_ue_info)
    slots = env.slots(w)
    rng.shuffle(slots)
    mine = [s for s in slots if s % 2 == bank]
    if not env.check(mine, f"{label}: bench error: no beat in bank {bank}"):
        return False
    if last:
        # the damaged entry is the bank's first push (oldest, restored last)
        dmg_slot = mine[0]
    else:
        dmg_slot = rng.choice(mine)
    t = env.cycle + 2
    dmg_word = None
    for k, s in enumerate(slots):
        lw = rng.getrandbits(env.nl)
        if s == dmg_slot:
            lw = (lw & ~(1 << lane)) | (we << lane)
            mk = (rng.getrandbits(env.nl) & ~(1 << lane)) | (rep << lane)
            word = env.codeword(bad_lane=lane)
            dmg_word = word
            env.rep_script.set(s % 2, s, word,
                               (rng.getrandbits(env.nl) & ~(1 << lane)) | (rst << lane))
        else:
            mk = rng.getrandbits(env.nl)
            word = env.codeword()
            env.rep_script.set(s % 2, s, word, rng.getrandbits(env.nl))
        env.push(t + k // 2, w, s, word, rep=mk, we=lw)
    t = w["last_push"] + 2
    elem = rng.randrange(64)
    if head == "trap":
        env.report(t, w, trap=1, cause=C_FP, elem=elem, flags=4)
        cause = C_ECC_UE
    else:
        env.report(t, w)
        if mc == "watchdog":
            env.wdog.add(t + 3)
            cause = C_WATCHDOG
        else:
            env.report(t + 3, m, mcheck=1, cause=C_RESIDUE)
            cause = C_RESIDUE
        elem = 0
    await env.wait_for(lambda: env.flushes[n_fl:], 300, "the flush")
    await env.wait_for(lambda: all(env.rsp_of(r)[1] is not None for r in recs), 600,
                       "the responses")
    await env.cycles(10)
    fl = env.flushes[n_fl:]
    env.check(len(fl) == 1, f"{label}: {len(fl)} flush pulses, expected 1")
    hd = w if m is None else m
    t_rsp = env.check_rsp(hd, ST_MCHECK, cause, elem, label=label)
    if m is not None:
        env.check_rsp(w, ST_FLUSHED, label=label)
    model.sync(env)
    ok = False
    if fl and t_rsp is not None:
        writes = match_restore(env, model, fl[0], t_rsp, label)
        any_ue, first = decide(env, writes, label)
        check_report(env, first, n_ue0, label)
        # the round is what it meant to be: the damaged entry was restored,
        # and it alone decides the report
        dw = [c for c, b, e in writes if e is not None and e["word"] == dmg_word]
        exp_rep = (rep if we else rst) == 0
        env.check(len(dw) == 1 and any_ue and (first is not None) == exp_rep and (
            first is None or first == (dw[0], {lane})),
            f"bench error: {label}: damaged entry restored {dw}, model {any_ue} {first}")
        if last and dw:
            after = [c for c, *_ in writes if c > dw[0]]
            env.check(not after, f"bench error: {label}: {len(after)} restore writes after "
                                 f"the damaged one (cycle {dw[0]})")
            env.check(t_rsp >= dw[0] + 2,
                      f"{label}: response in cycle {t_rsp}: the restore's busy does not "
                      f"cover the decision cycle {dw[0] + 1} of its last write")
        ok = True
        env.dut._log.info("%s: %d restore writes, damaged slot %d in cycle %s, hb_ue %s",
                          label, len(writes), dmg_slot, dw, env.hb_ue_info[n_ue0:])
    model.clear()
    env.restores.clear()
    clr = env.alloc(env.uop("clrtrap"))
    await env.wait_for(lambda: env.rsp_of(clr)[1] is not None, 300, "CLRTRAP")
    await env.cycles(3)
    return ok
