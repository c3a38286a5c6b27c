"""A combiner that records the pairs of element sets a reduction tree
combines (the shape of a tree, without arithmetic)."""


class PairTrace:
    """A combiner over sets of element indices that records the pairs it
    combines (the shape of a tree, without arithmetic)."""

    def __init__(self):
        self.pairs = set()
        self.flags = 0

    def __call__(self, x, y):
        if x is None:
            return y
        if y is None:
            return x
        self.pairs.add(frozenset((x, y)))
        return x | y
