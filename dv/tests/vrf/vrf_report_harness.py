"""VrfHarness with the ECC_UE reports and the save and restore marks
(bank_wr.old_rep) checked every cycle against UeReportModel as well, never
against the design.

Plans as VrfHarness's, with these rules: every read names its tag
((slot, tag, 0) for FMA ports and new shared requests; sh_orphan raises the
orphan bit of a held request); no automatic allocation, the allocation
handshake of a cycle is the plan entry alloc_hs: (valid, ready, tag) (none
without it); hb_ue: lane, as VrfHarness's. A restore write carries its
marks to put back (hb_rst_mark_we, hb_rst_mark: the lanes the saving write
wrote and their marks at the save), which restore_plan draws at random
unless a test gives them: the VRF is tested alone, so any pair is one a
history entry may hold.

Checks added to VrfHarness's: ecc_ue valid and the whole info (source, lane,
sub; pipe and block zero) every cycle against UeReportModel (before
VrfHarness's own report check, which runs too); old_rep the cycle after
every restore write, and after every save in place of VrfHarness's
save-mark rule. The scrubber's walk reads are seen from SCRUB_STATUS.POS, as
in VrfHarness; a test that enables the scrubber issues no shared read while
it runs. Double-bit errors only: no test of this harness reads a single-bit
error on an orphaned read.
"""

from collections import deque

from vrf_harness import SCRUB_POS_LSB, SCRUB_POS_W, VrfHarness
from vrf_report_model import UeReportModel

TAG_IDX_W = 4  # tag_t: wrap bit above four index bits
PLAIN_TAG = 0  # tag of a bench write whose index saves nothing (hb_save bit 0 clear)


def popcount(x):
    return bin(x).count("1")


class ReportHarness(VrfHarness):
    """Drives the plan's allocation handshakes; checks the ECC_UE reports
    (count, cycle, info) and the marks against UeReportModel."""

    def _hist_reset(self):
        super()._hist_reset()
        geo = self.geo
        self.rm = UeReportModel(geo.nslot, geo.nlanes, geo.cq_depth)
        self.cur_alloc_idx = None
        self.tags = list(range(geo.cq_depth))  # tag of each index's latest allocation
        self.next_idx = 0  # the index take_tags allocates next
        self.rst_chk = [None] * geo.NBANK
        self.rst_reps = []  # (cycle, bank, slot, expected old_rep) of every restore write
        self.walk_prev = None  # (slot, ue) of the walk read granted last cycle
        self.err_snap = {}
        self.pos_prev = None
        self.rm_due = {}  # cycle -> (lane, sub) of the expected ecc_ue report
        self.reports = []  # (cycle, lane, sub) of every ecc_ue report seen
        self.trace = deque(maxlen=12)

    # ------------------------------------------------------------------
    # Helpers for tests
    # ------------------------------------------------------------------
    def new_tag(self, idx):
        """The tag of the next allocation of index idx (the wrap bit flips)."""
        assert idx < self.geo.cq_depth
        self.tags[idx] ^= 1 << TAG_IDX_W
        return self.tags[idx]

    def alloc_plan(self, plan, idx):
        plan["alloc_hs"] = (1, 1, self.new_tag(idx))
        return plan

    async def allocate(self, idx, plan=None):
        """One cycle with an allocation of index idx; returns the new tag."""
        plan = self.alloc_plan(plan or {}, idx)
        await self.step(plan)
        return plan["alloc_hs"][2]

    async def take_tags(self, n):
        """n indices in turn, each freshly allocated; returns their tags."""
        tags = []
        for _ in range(n):
            tags.append(await self.allocate(self.next_idx))
            self.next_idx = (self.next_idx + 1) % self.geo.cq_depth
        return tags

    async def take_tag(self):
        return (await self.take_tags(1))[0]

    async def allocate_all(self):
        for idx in range(self.geo.cq_depth):
            await self.allocate(idx)

    def pipe(self, bank):
        """The FMA pipe whose bank phase is `bank` this cycle."""
        if self.geo.nfma == 1:
            return 0
        return next(p for p in range(self.geo.nfma) if self.fma_bank(p) == bank)

    def fma_read(self, plan, slot, tag, k=None):
        """An FMA read of slot by tag on operand port k of the pipe in the
        slot's bank phase this cycle."""
        if k is None:
            k = self.rng.randrange(self.geo.NREAD_FMA)
        port = self.pipe(slot & 1) * self.geo.NREAD_FMA + k
        assert port not in plan.get("fma_rd", {}), "test error: FMA port used twice"
        plan.setdefault("fma_rd", {})[port] = (slot, tag, 0)
        return plan

    def sh_read(self, plan, client, slot, tag):
        plan.setdefault("sh_rd", {})[client] = (slot, tag, 0)
        return plan

    def write_plan(self, plan, slot, lane_we, tag=PLAIN_TAG, words=None):
        """An FMA write of slot (the pipe in its bank phase)."""
        w = (slot, 0, tag, words or self.random_words(), lane_we)
        plan.setdefault("fma_wr", {})[self.pipe(slot & 1)] = w
        return plan

    def flip2(self):
        bits = self.rng.sample(range(self.geo.WORD_W), 2)
        return sum(1 << b for b in bits)

    async def damage(self, slot, lanes):
        """Slot written clean, then a double-bit error in each given lane
        (arm the injection, then write that lane alone)."""
        full = (1 << self.geo.nlanes) - 1
        await self.step(self.write_plan({}, slot, full))
        for lane in lanes:
            await self.step({"inj": (lane, self.flip2())})
            await self.step(self.write_plan({}, slot, 1 << lane))
            assert self.inj_armed is None, "injection not applied"
        _, status = self.model.read(slot)
        for lane in range(self.geo.nlanes):
            assert (status[lane] == "ue") == (lane in lanes)

    def restore_plan(self, plan, slot, ue_lanes=(), mark_we=None, mark=None):
        """A restore write of slot: random data, a double-bit flip mask in
        ue_lanes; the marks to put back (lane masks mark_we and mark) random
        unless given."""
        nl = self.geo.nlanes
        flips = [self.flip2() if l in ue_lanes else 0 for l in range(nl)]
        mark_we = self.rng.getrandbits(nl) if mark_we is None else mark_we
        mark = self.rng.getrandbits(nl) if mark is None else mark
        plan.setdefault("rst", {})[slot & 1] = (slot, self.random_words(), flips, mark_we, mark)
        return plan

    async def settle(self, extra=2):
        """Idle cycles until no shared request is held and no report is due
        (two at least: the reads of the last cycle reach their report)."""
        await self.drain(2)
        limit = 64
        while any(s is not None for s in self.sh_held) or self.rm_due or self.rm.pending:
            await self.step({})
            limit -= 1
            assert limit > 0, "reports still pending after 64 idle cycles"
        await self.drain(extra)

    def n_reports(self):
        return len(self.reports)

    # ------------------------------------------------------------------
    # Driving
    # ------------------------------------------------------------------
    def _drive(self, plan):
        geo, d = self.geo, self.dut
        new_sh = plan.get("sh_rd", {})
        for c in plan.get("sh_orphan", ()):
            assert self.sh_held[c] is not None and c not in new_sh, (
                "test error: orphan bit on a request that is not held")
        for rd in list(new_sh.values()) + list(plan.get("fma_rd", {}).values()):
            assert isinstance(rd, tuple), "test error: a read without its tag"
        for rd in plan.get("fma_rd", {}).values():
            assert rd[2] == 0, "test error: an orphaned FMA read"
        valid, ready, tag = plan.get("alloc_hs", (0, 0, 0))
        plan["alloc"] = tag if (valid and ready) else None
        super()._drive(plan)
        d.alloc_valid.value = valid
        d.alloc_ready.value = ready
        d.alloc_tag.value = tag
        idx = tag & ((1 << TAG_IDX_W) - 1)
        assert idx < geo.cq_depth, "test error: tag index past the queue depth"
        self.cur_alloc_idx = idx if (valid and ready) else None

    def _info(self, lane, sub):
        geo = self.geo
        return (geo.FSRC_ECC_UE << geo.FAULT_SRC_LSB) | (lane << geo.FAULT_LANE_LSB) | sub

    # ------------------------------------------------------------------
    # Checking
    # ------------------------------------------------------------------
    def _observe_walk(self):
        """A walk read granted last cycle: POS has moved in this cycle."""
        geo = self.geo
        pos = (self._get("scrub_status") >> SCRUB_POS_LSB) & ((1 << SCRUB_POS_W) - 1)
        self.walk_prev = None
        if self.pos_prev is not None and pos != self.pos_prev:
            slot = self.pos_prev
            assert pos == (slot + 1) % geo.nslot, f"scrub POS {slot} to {pos}"
            ue = ce = 0
            for lane in range(geo.nlanes):
                n = popcount(self.err_snap.get((slot, lane), 0))
                ue |= int(n == 2) << lane
                ce |= int(n == 1) << lane
            assert not ce, "test error: walk read of a corrected word (not modelled)"
            self.walk_prev = (slot, ue)
            self.stats["walk_reads"] += 1
            if ue:
                self.stats["walk_ue_reads"] += 1
        self.pos_prev = pos

    def _check_reads(self):
        self._observe_walk()
        super()._check_reads()

    def _trace_text(self):
        return "\ntrace (cycle: events | model):\n" + "\n".join(self.trace)

    def _check_faults(self):
        exp = self.rm_due.pop(self.cycle, None)
        valid = self._get("ecc_ue_valid")
        info = self._get("ecc_ue_info")
        want = "none" if exp is None else f"lane {exp[0]} sub {exp[1]} (info {self._info(*exp):#x})"
        msg = (f"cycle {self.cycle}: ecc_ue valid {valid} info {info:#x}, expected {want}"
               + self._trace_text())
        assert valid == int(exp is not None), msg
        if valid:
            assert info == self._info(*exp), msg
            self.reports.append((self.cycle, exp[0], exp[1]))
        super()._check_faults()

    def _check_push(self):
        geo = self.geo
        if self.walk_prev is not None:
            # A walk read addressed in the save cycle returned the saved word.
            slot, ue = self.walk_prev
            for b in range(geo.NBANK):
                e = self.push_chk[b]
                if e is not None and e[0] == slot:
                    self.push_chk[b] = (e[0], e[1], e[2], e[3] | ue)
                r = self.rst_chk[b]
                if r is not None and r[0] == slot:
                    self.rst_chk[b] = (slot, r[1] | ue)
        super()._check_push()
        old_rep = self._get("bank_old_rep")
        for b in range(geo.NBANK):
            r = self.rst_chk[b]
            if r is None:
                continue
            slot, rep = r
            got = self._field(old_rep, b, geo.nlanes)
            assert got == rep, (f"cycle {self.cycle} bank {b} slot {slot}: old_rep after the "
                                f"restore write {got:#x}, expected {rep:#x}" + self._trace_text())
            self.rst_reps.append((self.cycle, b, slot, rep))
            self.rst_chk[b] = None

    def _sample_hist(self, reads, per_bank):
        """Feeds this cycle to the report model (before its writes)."""
        geo, d, model = self.geo, self.dut, self.model
        busy = self.init_busy
        full = (1 << geo.nlanes) - 1
        written, restores = {}, {}
        for w in per_bank:
            if w is not None:
                written[w[0]] = written.get(w[0], 0) | w[4]
        if not busy:
            for slot, _, _, mark_we, mark in self.cur_rst.values():
                written[slot] = written.get(slot, 0) | mark_we
                restores[slot] = (mark_we & full, mark & full)
        self.cur_scrub_wr = None
        if int(d.scrub_wr_gnt.value):
            slot = self._get("scrub_wr_slot")
            lane_we = self._get("scrub_wr_lane_we")
            self.cur_scrub_wr = (slot, lane_we)
            written[slot] = written.get(slot, 0) | lane_we
        rd = []
        for _, _, slot, tag, orphan in reads:
            _, status = model.read(slot)
            ue = sum(1 << l for l, st in enumerate(status) if st == "ue")
            tidx = tag & ((1 << TAG_IDX_W) - 1)
            rd.append((slot, tidx, orphan, ue))
            if orphan:
                self.stats["orphan_reads"] += 1
                self.stats["orphan_ue_reads"] += int(bool(ue))
            elif ue:
                self.stats["tagged_ue_reads"] += 1
        saving = [b for b in range(geo.NBANK) if per_bank[b] is not None
                  and (self.hb_save >> (per_bank[b][2] & (geo.MAX_CQ - 1))) & 1]
        slots = [per_bank[b][0] for b in saving] + list(restores)
        reps = self.rm.cycle(rd, self.walk_prev, written, restores, self.cur_alloc_idx,
                             self.cur_hb_ue, slots)
        # VrfHarness's own report rules take the walk read from here.
        self.walk_ue = 0 if self.walk_prev is None else self.walk_prev[1]
        for b in range(geo.NBANK):
            self.push_chk[b] = None
            self.rst_chk[b] = None
        for b in saving:
            w = per_bank[b]
            self.push_chk[b] = (w[0], w[2], model.raw(w[0]), reps[w[0]])
            self.stats["saves"] += 1
        if not busy:
            for b, (slot, *_) in self.cur_rst.items():
                self.rst_chk[b] = (slot, reps[slot])
        if self.rm.out is not None:
            self.rm_due[self.cycle + 1] = self.rm.out
        self.err_snap = dict(model.err)
        ev = [f"{k}{i}:s{s}/t{t}{'/orph' if o else ''}{f'/ue{u:x}' if u else ''}"
              for (k, i, _, _, _), (s, t, o, u) in zip(reads, rd)]
        if self.cur_alloc_idx is not None:
            ev.append(f"alloc {self.cur_alloc_idx}")
        if self.walk_prev is not None:
            ev.append(f"walk(t-1) s{self.walk_prev[0]}/ue{self.walk_prev[1]:x}")
        if self.cur_hb_ue is not None:
            ev.append(f"hb_ue lane {self.cur_hb_ue}")
        ev += [f"wr s{s}/{m:x}" for s, m in written.items()]
        ev += [f"rst s{s}/we{we:x}/mark{m:x}" for s, (we, m) in restores.items()]
        ev += [f"save s{per_bank[b][0]}" for b in saving]
        self.trace.append(
            f"{self.cycle}: {' '.join(ev) or '-'} | new {len(self.rm.sources)} "
            f"pending {self.rm.pending} report@{self.cycle + 1} {self.rm.out}")
