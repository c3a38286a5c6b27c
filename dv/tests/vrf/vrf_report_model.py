"""Expected uncorrectable-error reports (ecc_ue) and reported-since-written
marks of the register file, cycle by cycle.

Written from the register file chapter's rules for fault reports and marks
(Fault reports; Reported-since-written marks), with the read timing of the
unit (request and grant in C0, ue in C1, report in C2):
- one report per reading instruction: a read carries its instruction's
  completion-queue tag; per tag index a reported bit, set in C1 of a read of
  that tag that returns an uncorrectable lane word, cleared by an
  allocation of the index (valid and ready); an allocation and a set of one
  index in one cycle: the allocation wins. A read reports when its tag's bit
  is clear in its C1 cycle; the reads of one tag in one cycle make one
  report;
- an orphaned read (orphan = 1) reports nothing, sets no reported bit and
  no mark;
- every scrubber walk read that returns an uncorrectable lane word reports
  (info.sub = 1 when it is the only source of its cycle); a restore's report
  (hb_ue, valid in cycle t) is a source of cycle t, like a read's ue;
- reports are counted: a cycle with n >= 1 new reports emits one in the next
  cycle with that cycle's info (lowest uncorrectable lane among its
  sources) and adds n - 1 to a pending count; a cycle with no new report
  and a pending count emits one with the info of the most recent cycle that
  had a new report, and decrements the count;
- marks per slot and lane: set at the end of C1 by a non-orphan read (or a
  walk read) that returned the lane word uncorrectable, unless the lane word
  was written in C0 or is written in C1; cleared by every write of the lane
  word; a restore write puts back the marks of the save: on the lanes of its
  rst_mark_we the mark becomes rst_mark (wins over a set in its cycle); a
  lane outside rst_mark_we keeps its mark as if it were not written (a set
  in C1, or of a read whose C0 is the restore cycle, still takes it);
- old_rep of a save or a restore write in cycle t: the mark held in t, OR
  the sets of that slot formed in t, OR the uncorrectable lanes of the
  non-orphan reads (and walk reads) of that slot addressed in t.
"""


class UeReportModel:
    """Reported bits per tag index, pending report count, marks per slot."""

    def __init__(self, nslot, nlanes, cq_depth):
        self.nslot = nslot
        self.nlanes = nlanes
        self.cq_depth = cq_depth
        self.reset()

    def reset(self):
        """After reset and the clear that follows it: no mark, no report
        pending, every reported bit clear."""
        self.mark = [0] * self.nslot
        self.rep = [False] * self.cq_depth
        self.pending = 0
        self.last = None  # (lane, sub) of the latest cycle with a new report
        self.prev_reads = []  # reads addressed in the previous cycle
        self.prev_written = {}  # slot -> lanes written in the previous cycle
        self.out = None  # ecc_ue of the next cycle: None or (lane, sub)
        self.max_pending = 0
        self.formed = 0  # reports formed
        self.sources = []  # the sources of the current cycle (for traces)

    @staticmethod
    def lanes_of(mask):
        return [lane for lane in range(8) if (mask >> lane) & 1]

    def cycle(self, reads, walk, written, restores, alloc, hb_ue, saves):
        """One cycle t.

        reads:    [(slot, idx, orphan, ue)] instruction reads addressed in t
                  (ue: mask of the lanes the read returns uncorrectable);
        walk:     (slot, ue) of the scrubber walk read addressed in t - 1, or
                  None;
        written:  {slot: lanes} written in t by any writer, as the marks see
                  them (a restore write: its rst_mark_we lanes);
        restores: {slot: (rst_mark_we, rst_mark)} restore writes of t;
        alloc:    tag index allocated in t, or None;
        hb_ue:    lane of a restore report valid in t, or None;
        saves:    slots saved or restored in t (their old_rep).
        Returns {slot: old_rep} for saves, without the walk read addressed in
        t (the caller adds it when it sees that read); sets self.out.
        """
        full = (1 << self.nlanes) - 1
        # Reports formed in t: C1 of the reads of t - 1.
        sources = []  # (lanes, scrubber)
        by_tag = {}
        for slot, idx, orphan, ue in self.prev_reads:
            if ue and not orphan:
                by_tag[idx] = by_tag.get(idx, 0) | ue
        for idx, ue in sorted(by_tag.items()):
            if not self.rep[idx]:
                sources.append((ue, False))
        if walk is not None and walk[1]:
            sources.append((walk[1], True))
        if hb_ue is not None:
            sources.append((1 << hb_ue, False))
        self.sources = sources
        if sources:
            lane = min(min(self.lanes_of(m)) for m, _ in sources)
            sub = int(len(sources) == 1 and sources[0][1])
            self.out = (lane, sub)
            self.last = self.out
            self.pending += len(sources) - 1
            self.formed += len(sources)
        elif self.pending:
            self.out = self.last
            self.pending -= 1
        else:
            self.out = None
        self.max_pending = max(self.max_pending, self.pending)
        # Reported bits: set in C1, cleared by an allocation (which wins).
        for idx in by_tag:
            self.rep[idx] = True
        if alloc is not None:
            self.rep[alloc] = False
        # Mark sets formed in t (not for lanes written in t - 1).
        sets = {}
        prev = [(s, ue) for s, _, orphan, ue in self.prev_reads if ue and not orphan]
        if walk is not None and walk[1]:
            prev.append(walk)
        for slot, ue in prev:
            m = ue & ~self.prev_written.get(slot, 0)
            if m:
                sets[slot] = sets.get(slot, 0) | m
        # old_rep of the saves and restore writes of t.
        reps = {}
        for slot in saves:
            r = self.mark[slot] | sets.get(slot, 0)
            for s, _, orphan, ue in reads:
                if s == slot and not orphan:
                    r |= ue
            reps[slot] = r & full
        # Marks at the end of t.
        for slot, m in sets.items():
            self.mark[slot] |= m
        for slot, lanes in written.items():
            self.mark[slot] &= ~lanes
        for slot, (mark_we, mark) in restores.items():
            self.mark[slot] = ((self.mark[slot] & ~mark_we) | (mark & mark_we)) & full
        self.prev_reads = list(reads)
        self.prev_written = dict(written)
        return reps
