"""The history-buffer bench's model of the restore and of its ECC report,
written from the commit chapter (History buffer: save, freeing, restore;
Trap sequence; Machine checks).

HbModel keeps, per bank, every entry in push order: slot, writer, tag, raw
word, the saving write's lane enables (``we``) and the VRF's mark at the save
(``rep``), for the live entries (pushed, the writer not retired OK): an OK
retirement frees its writer's entries; a trap or machine-check retirement
clears the buffer. A restore writes, per bank, the live entries youngest
first, each with the marks the VRF is to put back: ``hb.rst_mark_we`` the
entry's ``we`` and ``hb.rst_mark`` its ``rep``, in the write cycle.

The report decision, per restore write: a lane word is uncorrectable when
the bench's SECDED reference decodes it so; lane l is marked when the saving
write wrote it and the save's mark is set (``we = 1``: ``rep``), or, when it
did not (``we = 0``), when the VRF's mark of the word the restore overwrote
is set (``rst_rep``, given in the cycle after the write). The restore
reports once, the cycle after the decision (two cycles after the write), for
the first uncorrectable lane word not marked in restore order; the chapter
fixes no order among the lane words and the two banks of one cycle, so the
report may name any of those of the earliest restore cycle that holds one.
Every uncorrectable restored lane word, marked or not, makes the restore's
status (a TRAP becomes MCHECK with cause ECC_UE)."""

from hb_env import FSRC_ECC_UE, NB
from secded_ref import COLS, syndrome

LANE_MASK = (1 << 72) - 1  # one raw lane word: 64 data and 8 check bits


def lane_ue(lw):
    """Uncorrectable status of a raw 72-bit lane word (common cells chapter,
    SECDED): a syndrome that is neither zero, a data column nor one bit."""
    s = syndrome(lw & ((1 << 64) - 1), lw >> 64)
    return s != 0 and s not in COLS and bin(s).count("1") != 1


def word_ue(word, nl):
    """Lane mask of the uncorrectable lane words of a raw beat."""
    return sum(1 << ln for ln in range(nl) if lane_ue(word >> (72 * ln) & LANE_MASK))


def marked(ent, rst_rep):
    """Lane mask of an entry's marked lane words at its restore, with the
    VRF's mark rst_rep of the word the restore overwrote."""
    return (ent["we"] & ent["rep"]) | (~ent["we"] & rst_rep)


class HbModel:
    def __init__(self, nl):
        self.nl = nl
        self.banks = [[] for _ in range(NB)]

    def push(self, info):
        """An entry from one of the bench's recorded pushes (hb_env push_info)."""
        ent = dict(info)
        self.banks[info["bank"]].append(ent)
        return ent

    def sync(self, env):
        """Take every push the bench has made since the last call."""
        n = getattr(self, "_n", 0)
        for info in env.push_info[n:]:
            self.push(info)
        self._n = len(env.push_info)

    def free(self, rec):
        """rec retired OK: its entries are no longer restored (and leave the
        model)."""
        self.banks = [[e for e in bank if e["rec"] is not rec] for bank in self.banks]

    def clear(self):
        """A trap or machine check retired: the buffer is empty."""
        self.banks = [[] for _ in range(NB)]

    def order(self, b):
        """Bank b's restore: its live entries, youngest first."""
        return self.banks[b][::-1]


def match_restore(env, model, t0, t1, label, optional=None):
    """The restore writes of cycles [t0, t1] against the model: per bank
    exactly the live entries youngest first (slot and raw word), where the
    entries of optional (a machine-checked head, whose destination is
    unspecified) may be left out. Returns the writes as (cycle, bank, entry)
    in cycle order, each matched to its model entry (None when it matches
    none)."""
    out = []
    for b in range(NB):
        exp = model.order(b)
        got = [(c, s, w) for c, bank, s, w in env.restores if bank == b and t0 <= c <= t1]
        k = 0
        for i, (c, s, w) in enumerate(got):
            while k < len(exp) and optional is not None and exp[k]["rec"] is optional and (
                    (exp[k]["slot"], exp[k]["word"]) != (s, w)):
                k += 1
            if k == len(exp) or (exp[k]["slot"], exp[k]["word"]) != (s, w):
                env.error(f"{label}: bank {b}: restore write {i} (cycle {c}, slot {s}) is not "
                          f"the next live entry youngest first (expected slot "
                          f"{exp[k]['slot'] if k < len(exp) else None})")
                out.append((c, b, None))
                k = len(exp)
                continue
            out.append((c, b, exp[k]))
            k += 1
        left = [e for e in exp[k:] if optional is None or e["rec"] is not optional]
        env.check(not left, f"{label}: bank {b}: {len(left)} of {len(exp)} live entries not "
                            f"restored (first slot {left[0]['slot'] if left else None})")
    return sorted(out, key=lambda x: (x[0], x[1]))


def decide(env, writes, label):
    """The model's decision over matched restore writes (cycle, bank, entry),
    with the rst_rep the bench gave for each: (any uncorrectable lane word
    restored, None or (cycle, lanes) of the earliest restore cycle holding an
    unmarked one). Checks hb.rst_mark_we and hb.rst_mark of every write on
    the way (the entry's we and rep)."""
    any_ue = False
    first = None
    seen = {(c, b): (mwe, mk, rr) for c, b, _, mwe, mk, rr in env.rst_marks}
    for c, b, ent in writes:
        if ent is None:
            continue
        ue = word_ue(ent["word"], env.nl)
        if not env.check((c, b) in seen, f"{label}: cycle {c} bank {b}: no rst_rep given "
                                         f"for the restore write"):
            continue
        mwe, mk, rr = seen[(c, b)]
        env.check(mwe == ent["we"] and mk == ent["rep"],
                  f"{label}: cycle {c} bank {b} (slot {ent['slot']}): hb.rst_mark_we "
                  f"{mwe:#x}, hb.rst_mark {mk:#x} in the restore write cycle, expected the "
                  f"entry's lane enables {ent['we']:#x} and mark {ent['rep']:#x}")
        open_ = ue & ~marked(ent, rr)
        any_ue = any_ue or ue != 0
        lanes = {ln for ln in range(env.nl) if open_ >> ln & 1}
        if lanes:
            if first is None:
                first = (c, set(lanes))
            elif first[0] == c:
                first[1].update(lanes)
    return any_ue, first


def check_report(env, first, n_ue0, label):
    """hb_ue reports since index n_ue0 of the bench's record: one exactly when
    first names an unmarked uncorrectable restore write, two cycles after that
    write's cycle, source ECC_UE, a lane of first's lanes; none otherwise."""
    got = env.hb_ue_info[n_ue0:]
    exp_n = 1 if first is not None else 0
    env.check(len(got) == exp_n,
              f"{label}: {len(got)} hb_ue reports (cycles {[g[0] for g in got]}), expected "
              f"{exp_n}" + (f" (first unmarked uncorrectable lane words {sorted(first[1])} "
                            f"restored in cycle {first[0]})" if first else ""))
    if first is not None and got:
        c, src, lane = got[0]
        env.check(src == FSRC_ECC_UE, f"{label}: hb_ue source {src}, expected ECC_UE")
        env.check(c == first[0] + 2,
                  f"{label}: hb_ue in cycle {c}, expected {first[0] + 2} (restore write in "
                  f"cycle {first[0]}, its decision with rst_rep in the next cycle, the "
                  f"report in the cycle after the decision)")
        env.check(lane in first[1],
                  f"{label}: hb_ue lane {lane}, expected one of {sorted(first[1])} (the "
                  f"unmarked uncorrectable lane words restored in cycle {first[0]})")
    return got


class ScriptedRep:
    """rst_rep responder (hb_env rst_rep_fn): per pushed entry (bank, slot,
    word) the lane mask the test planned; for a write of any other word the
    environment's record of the VRF's marks."""

    def __init__(self, env):
        self.env = env
        self.plan = {}

    def set(self, bank, slot, word, mask):
        self.plan[(bank, slot, word)] = mask

    def __call__(self, cycle, bank, slot, word):
        return self.plan.get((bank, slot, word))


def plan_marks(rng, nl, dmg, open_):
    """(we, rep, rst_rep) lane masks of an entry whose uncorrectable lanes are
    dmg, of which open_ are to be unmarked: each damaged lane is marked or
    left unmarked, at random, through the saving write's mark (written, rep)
    or through the VRF's mark at the restore (unwritten, rst_rep), the other
    mark random; clean lanes get random bits."""
    we = rep = rst = 0
    for ln in range(nl):
        b = 1 << ln
        w, r, s = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)
        if dmg & b:
            mk = 0 if open_ & b else 1
            if w:
                r = mk
            else:
                s = mk
        we |= w * b
        rep |= r * b
        rst |= s * b
    return we, rep, rst


def age_order(work):
    """Reorder a shuffled push list [(rec, slot)] so that the saves of one
    slot come oldest writer first (the scoreboard orders the writes of one
    register), keeping the positions the slot takes in the list."""
    out = list(work)
    at = {}
    for k, (_, s) in enumerate(work):
        at.setdefault(s, []).append(k)
    for s, ks in at.items():
        recs = sorted((work[k][0] for k in ks), key=lambda r: r["cycle"])
        for k, r in zip(ks, recs):
            out[k] = (r, s)
    return out
