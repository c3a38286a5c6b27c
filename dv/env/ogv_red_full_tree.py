"""The full tree of a tree-order reduction's selection test: every combine a
datapath could do at each stage, with the flags of all of them (the tree
order itself is dv/model/reduce.py)."""

from model import reduce as R


class FullTree:
    """The selection's tree of every combine a datapath of nlanes lanes
    could do at each stage: stage A as the order, then in stage B every lane
    l combines with lane l + d and in stage C every position p of every lane
    with position p + d, all from the stage's old values; a lane or position
    past the last one is taken as inactive (wrap False) or as the one at
    (l + d) mod NLANES, (p + d) mod P (wrap True). run() returns the OR of
    the flags."""

    def __init__(self, funct, fmt, rm, wrap):
        self.comb = R.Combiner(funct, fmt, rm)
        self.wrap = wrap

    def run(self, elems, nlanes, width):
        comb, wrap = self.comb, self.wrap
        per_lane = 64 // width
        word = R.fold_beats(comb, elems, nlanes, width)

        def at(seq, i, size):
            if i < size:
                return seq(i)
            return seq(i % size) if wrap else None

        d = nlanes // 2
        while d >= 1:
            old = list(word)
            word = [comb(old[ln * per_lane + q],
                         at(lambda k: old[k * per_lane + q], ln + d, nlanes))
                    for ln in range(nlanes) for q in range(per_lane)]
            d //= 2
        d = per_lane // 2
        while d >= 1:
            old = list(word)
            word = [comb(old[ln * per_lane + p],
                         at(lambda k: old[ln * per_lane + k], p + d, per_lane))
                    for ln in range(nlanes) for p in range(per_lane)]
            d //= 2
        return comb.flags
