"""Commit reference: the response the programming model gives each command.

Written from the programming model chapter (responses, traps, trapped state,
accrued flags, configuration commands) and the commit rules of the unit: an
entry younger than a trap that was allocated up to the flush cycle is answered
FLUSHED. One Entry per allocated command; respond() walks them in program
order and returns the expected response (None for a suppressed OK).
"""

ST_OK, ST_TRAP, ST_MCHECK, ST_FLUSHED, ST_BUS_ERROR = range(5)
SETVL, SETRM, SETTRAP, CLRTRAP, FENCE, GETFLAGS, CLRFLAGS = range(7)
CFG_KINDS = (SETVL, SETRM, SETTRAP, CLRTRAP, FENCE, GETFLAGS, CLRFLAGS)
TAG_IDX_W = 4  # index field of a tag: log2 of the largest queue depth (16)


def predict_tag(n, depth):
    """Tag of the n-th allocation since reset (commit chapter, Completion
    queue): index n mod depth, and a wrap bit, above the index field, that
    toggles each time the tail passes the last index. Entries are never
    de-allocated out of order (a trap flushes but keeps them), so the tail
    advances by one per accepted allocation."""
    return (((n // depth) & 1) << TAG_IDX_W) | (n % depth)


class CommitModel:
    def __init__(self):
        self.entries = []
        self.next = 0  # next entry to answer
        self.accrued = 0
        self.trapped = False
        self.flush_cycles = []  # ctl.flush pulse cycles, in order
        self.traps_taken = 0
        self.flush_limit = -1  # entries allocated up to this cycle are flushed
        self.ok_tags = []  # tags of OK commits (ctl.commit_valid order)
        self.vcfgs = []  # vcfg of OK configuration commits
        self.irqs = 0
        self.retired = 0

    def _outcome(self, e, trap_base):
        """Status of entry e; trap_base is the index after the last trap."""
        u = e.uop
        if u["pre_status"] == ST_FLUSHED:
            return "flushed"
        if e.idx >= trap_base and e.alloc_cycle <= self.flush_limit:
            return "flushed"
        if u["pre_status"] == ST_TRAP:
            return "trap"
        if e.cpl is not None and e.cpl["mcheck"]:
            return "mcheck"
        if e.cpl is not None and e.cpl["trap"]:
            return "trap"
        return "ok"

    def respond(self):
        """Expected responses of the next entries up to and including the next
        one that answers; None when the next entry is not yet known."""
        while self.next < len(self.entries):
            e = self.entries[self.next]
            u = e.uop
            base = getattr(self, "_trap_base", 0)
            out = self._outcome(e, base)
            if out in ("ok", "trap", "mcheck") and u["unit"] != 0 and e.cpl is None:
                return None  # not complete yet
            self.next += 1
            self.retired += 1
            self.irqs += u["irq"]
            rsp = dict(htag=u["host_tag"], seq=u["seq"], flags=0, cause=0, elem=0, result=0,
                       zero=0)
            if out == "flushed":
                rsp["status"] = ST_FLUSHED
                return rsp
            if out in ("trap", "mcheck"):
                if self.traps_taken >= len(self.flush_cycles):
                    self.next -= 1
                    self.retired -= 1
                    self.irqs -= u["irq"]
                    return None  # the flush pulse has not been seen yet
                self.flush_limit = self.flush_cycles[self.traps_taken]
                self.traps_taken += 1
                self._trap_base = e.idx + 1
                self.trapped = True
                rsp["status"] = ST_MCHECK if out == "mcheck" else ST_TRAP
                if e.cpl is not None:
                    rsp.update(flags=e.cpl["flags"], cause=e.cpl["cause"], elem=e.cpl["elem"])
                else:
                    rsp["cause"] = u["pre_cause"]
                return rsp
            # OK
            flags = e.cpl["flags"] if e.cpl is not None else 0
            rsp.update(status=ST_OK, flags=flags)
            self.ok_tags.append(e.tag)
            if e.kind == "cfg":
                fn = u["funct"]
                self.vcfgs.append((u["vl"], u["sew"], u["lmul"], u["rm"], u["trap_en"]))
                if fn == SETVL:
                    rsp["result"] = u["vl"]
                elif fn == GETFLAGS:
                    rsp["result"] = self.accrued
                elif fn == CLRTRAP:
                    self.trapped = False
                if fn == CLRFLAGS:
                    self.accrued = 0
            else:
                self.accrued |= flags
                if e.cpl is not None:
                    rsp["result"] = e.cpl["result"]
            if u["suppress"]:
                continue
            return rsp
        return None
