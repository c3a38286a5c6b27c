"""Cycle model of the divide lane's five-stage pipeline, written from the
divide and square root chapter (Lane core: Ports, Handshake, latency and
abort, Pipeline, Residue check), for the overlap tests of the lane bench.

Stages A (prepare), I (iterate, cnt digits left), T (remain), R (round), O
(output), at most one operation each, in acceptance order from O back to A.
Per cycle, from the output back:

    o_free = !O || out_ready      r_free = !R || o_free      t_free = !T || r_free
    I leaves (into T) when cnt == 1 and t_free; otherwise a digit is computed
    when cnt != 1 (iter_o = I && (cnt != 1 || t_free))
    A, iterating, moves into I when I is empty or leaves; A, special, moves
    straight into T when I is empty and t_free
    in_ready = A free in the next cycle (empty, or its operation leaves now)
               && (I holds nothing in the next cycle
                   || the presented operation iterates && (cnt == 2
                      || cnt == 1 && I is held by a full remain stage))
    out_valid = O && !flush

A flush drops every operation (the one accepted in the flush cycle too).
An operation iterates when an active element has finite non-zero operands
(for the square root a positive radicand); its iteration count is the
chapter's table's (FP64 28 / 25, FP32 14 / 10, FP16 7 / 4, BF16 6 / 2).

Residue checks: an iterated operation's round cycle is the cycle it moves
from R to O, or a flush cycle that finds it in R; its check cycle is its
first cycle in O (the cycle after the round cycle), and a mismatch pulses
res_err_o in the cycle after the check cycle. An operation in R at a flush
is checked as if it had moved (pulse two cycles after the flush), one in
its check cycle at a flush is checked (pulse in the next cycle)."""

import div_config as cfg
import div_ref as ref
from model.fpexact import GEOM


def _finite_nonzero(fmt, bits):
    eb, mb = GEOM[fmt]
    e = (bits >> mb) & ((1 << eb) - 1)
    f = bits & ((1 << mb) - 1)
    return e != (1 << eb) - 1 and not (e == 0 and f == 0)


def _negative(fmt, bits):
    return (bits >> (ref.ELEM_W[fmt] - 1)) & 1


def half_iterates(op, h):
    """Whether active half h of op iterates (chapter: finite, non-zero
    operands; a positive radicand)."""
    if not (op.act >> h) & 1:
        return False
    x = ref.elem(op.x, op.fmt, h)
    if op.sqrt:
        return _finite_nonzero(op.fmt, x) and not _negative(op.fmt, x)
    return _finite_nonzero(op.fmt, x) and _finite_nonzero(op.fmt, ref.elem(op.y, op.fmt, h))


def iterating_halves(op):
    return [h for h in ref.halves(op.fmt) if half_iterates(op, h)]


def iterates(op):
    return bool(iterating_halves(op))


def iterations(op):
    """The chapter's iteration count: its latency L less the four stages."""
    return cfg.CHAPTER_LAT[op.fmt][int(op.sqrt)] - cfg.SPECIAL_LAT


class StageModel:
    STAGES = ("A", "I", "T", "R", "O")

    def __init__(self):
        self.reset()

    def reset(self):
        self.st = {s: None for s in self.STAGES}
        self.cnt = 0
        self.o_first = False  # O's operation is in its first cycle there

    def occupancy(self):
        return {s: op for s, op in self.st.items() if op is not None}

    def outputs(self, presented, out_ready, flush):
        """Combinational outputs of this cycle: (in_ready, out_valid, iter),
        and the moves that the next edge makes."""
        st = self.st
        o_free = st["O"] is None or out_ready
        r_free = st["R"] is None or o_free
        t_free = st["T"] is None or r_free
        i_v = st["I"] is not None
        i_leaves = i_v and self.cnt == 1 and t_free
        it = i_v and (self.cnt != 1 or t_free)
        a = st["A"]
        a_to_i = a is not None and iterates(a) and (not i_v or i_leaves)
        a_to_t = a is not None and not iterates(a) and not i_v and t_free
        a_free = a is None or a_to_i or a_to_t
        i_next_empty = (not i_v or i_leaves) and not a_to_i
        held_last = i_v and self.cnt == 1 and not t_free
        pres_iter = presented is not None and iterates(presented)
        in_ready = a_free and (i_next_empty or (pres_iter and i_v and
                                                (self.cnt == 2 or held_last)))
        out_valid = st["O"] is not None and not flush
        self._moves = dict(o_free=o_free, r_free=r_free, t_free=t_free, i_leaves=i_leaves,
                           it=it, a_to_i=a_to_i, a_to_t=a_to_t)
        return in_ready, out_valid, it

    def step(self, accepted_op, out_ready, flush):
        """The clock edge. Returns the operations whose residue check is made
        in this cycle's round stage (they move R -> O, or sit in R or in
        their check cycle at a flush) as (op, pulse delay after this cycle),
        and the operation taken from O (or None)."""
        st, m = self.st, self._moves
        checks = []
        if flush:
            if st["R"] is not None and iterates(st["R"]):
                checks.append((st["R"], 2))
            if st["O"] is not None and self.o_first and iterates(st["O"]):
                checks.append((st["O"], 1))
            self.reset()
            return checks, None
        if st["O"] is not None and self.o_first and iterates(st["O"]):
            checks.append((st["O"], 1))
        taken = st["O"] if (st["O"] is not None and out_ready) else None
        new = dict(st)
        o_first = False
        if taken is not None:
            new["O"] = None
        if st["R"] is not None and m["o_free"]:
            new["O"] = st["R"]
            new["R"] = None
            o_first = True
        elif st["O"] is not None and taken is None:
            o_first = False
        if st["T"] is not None and m["r_free"]:
            new["R"] = st["T"]
            new["T"] = None
        cnt = self.cnt
        if m["i_leaves"]:
            new["T"] = st["I"]
            new["I"] = None
        elif m["it"]:
            cnt -= 1
        if m["a_to_t"]:
            new["T"] = st["A"]
            new["A"] = None
        if m["a_to_i"]:
            new["I"] = st["A"]
            new["A"] = None
            cnt = iterations(st["A"])
        if accepted_op is not None:
            new["A"] = accepted_op
        self.st, self.cnt, self.o_first = new, cnt, o_first
        return checks, taken
