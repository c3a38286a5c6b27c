"""One completion-queue entry as the commit tests track it."""


class Entry:
    def __init__(self, idx, tag, uop, alloc_cycle, kind):
        self.idx, self.tag, self.uop, self.alloc_cycle = idx, tag, uop, alloc_cycle
        self.kind = kind  # "cfg", "illegal", "flushed", "fma", "load", "store"
        self.cpl = None  # completion report fields once sent
