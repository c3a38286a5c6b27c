"""VrfHarness with the reading instruction's tag and orphan bit on every
read port, completion-queue allocations, the restore's lane status
(hb_rst_ue) and the restore report input (hb_ue); the ecc_ue report and the
save and restore marks (bank_wr.old_rep) are checked every cycle against
UeReportModel, never against the design.

Plan keys beyond VrfHarness's:
  fma_tag: {port: tag}         tag of each FMA read of the cycle (required)
  sh_tag:  {client: tag}       tag of each new shared request (required)
  orphan:  [client, ...]       held shared requests whose orphan bit rises
                               in this cycle (it stays set until the grant)
  alloc:   (valid, ready, tag) allocation handshake of the cycle
  hb_ue:   lane                restore report (hb_ue.valid) in this cycle
A restore write's hb_rst_ue is the lanes of its word with a double-bit
flip mask (the history buffer's decode of the word it restores).

Checks added: ecc_ue valid and info (source, lane, sub; pipe and block
zero) every cycle; old_rep the cycle after every restore write (and after
every save, in place of the harness's own save-mark rule). The scrubber's
walk reads are seen from SCRUB_STATUS.POS, as in VrfHarness; a test that
enables the scrubber issues no shared read while it runs. Double-bit
errors only: no test of this harness reads a single-bit error on an
orphaned read.
"""

from collections import deque

from vrf_harness import SCRUB_POS_LSB, SCRUB_POS_W, VrfHarness
from vrf_report_model import UeReportModel

TAG_IDX_W = 4  # tag_t: wrap bit above four index bits
PLAIN_TAG = 0  # tag of a bench write whose index saves nothing (hb_save bit 0 clear)
INPUTS = ("fma_rd_tag", "fma_rd_orphan", "sh_rd_tag", "sh_rd_orphan", "alloc_valid",
          "alloc_ready", "alloc_tag", "hb_rst_ue", "hb_ue_valid", "hb_ue_info")


def popcount(x):
    return bin(x).count("1")


class ReportHarness(VrfHarness):
    """Drives tags, orphan bits, allocations and restore status; checks the
    ECC_UE report count, info and the marks against UeReportModel."""

    def _hist_reset(self):
        super()._hist_reset()
        geo = self.geo
        self.rm = UeReportModel(geo.nslot, geo.nlanes, geo.cq_depth)
        self.sh_tag = [0] * geo.NSH
        self.sh_orphan = [0] * geo.NSH
        self.cur_fma_tag = {}
        self.cur_alloc = None
        self.cur_hb_ue = None
        self.tags = list(range(geo.cq_depth))  # tag of each index's latest allocation
        self.rst_chk = [None] * geo.NBANK
        self.rst_reps = []  # (cycle, bank, slot, expected old_rep) of every restore write
        self.walk_prev = None  # (slot, ue) of the walk read granted last cycle
        self.err_snap = {}
        self.pos_prev = None
        self.ue_due = {}  # cycle -> (lane, sub) of the expected ecc_ue report
        self.reports = []  # (cycle, lane, sub) of every ecc_ue report seen
        self.trace = deque(maxlen=12)

    def _idle_inputs(self):
        super()._idle_inputs()
        for name in INPUTS:
            getattr(self.dut, name).value = 0

    # ------------------------------------------------------------------
    # Helpers for tests
    # ------------------------------------------------------------------
    def new_tag(self, idx):
        """The tag of the next allocation of index idx (the wrap bit flips)."""
        assert idx < self.geo.cq_depth
        self.tags[idx] ^= 1 << TAG_IDX_W
        return self.tags[idx]

    def alloc_plan(self, plan, idx):
        plan["alloc"] = (1, 1, self.new_tag(idx))
        return plan

    async def allocate(self, idx, plan=None):
        """One cycle with an allocation of index idx; returns the new tag."""
        plan = self.alloc_plan(plan or {}, idx)
        await self.step(plan)
        return plan["alloc"][2]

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
        plan.setdefault("fma_rd", {})[port] = slot
        plan.setdefault("fma_tag", {})[port] = tag
        return plan

    def sh_read(self, plan, client, slot, tag):
        plan.setdefault("sh_rd", {})[client] = slot
        plan.setdefault("sh_tag", {})[client] = tag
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

    def restore_plan(self, plan, slot, ue_lanes=()):
        """A restore write of slot: random data, a double-bit flip mask in
        ue_lanes."""
        flips = [self.flip2() if l in ue_lanes else 0 for l in range(self.geo.nlanes)]
        plan.setdefault("rst", {})[slot & 1] = (slot, self.random_words(), flips)
        return plan

    async def settle(self, extra=2):
        """Idle cycles until no shared request is held and no report is due."""
        limit = 64
        while any(s is not None for s in self.sh_held) or self.ue_due or self.rm.pending:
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
        for c in plan.get("orphan", ()):
            assert self.sh_held[c] is not None and c not in new_sh, (
                "test error: orphan bit on a request that is not held")
            self.sh_orphan[c] = 1
        for c in new_sh:
            self.sh_tag[c] = plan["sh_tag"][c]
            self.sh_orphan[c] = 0
        super()._drive(plan)
        ft = dict(plan.get("fma_tag", {}))
        for i in plan.get("fma_rd", {}):
            assert i in ft, "test error: FMA read without a tag"
        self.cur_fma_tag = ft
        d.fma_rd_tag.value = self._pack([ft.get(i, 0) for i in range(geo.nfp)], geo.TAG_W)
        d.fma_rd_orphan.value = 0
        d.sh_rd_tag.value = self._pack(self.sh_tag, geo.TAG_W)
        d.sh_rd_orphan.value = self._pack(
            [self.sh_orphan[c] if self.sh_held[c] is not None else 0 for c in range(geo.NSH)], 1)
        valid, ready, tag = plan.get("alloc", (0, 0, 0))
        d.alloc_valid.value = valid
        d.alloc_ready.value = ready
        d.alloc_tag.value = tag
        idx = tag & ((1 << TAG_IDX_W) - 1)
        assert idx < geo.cq_depth, "test error: tag index past the queue depth"
        self.cur_alloc = idx if (valid and ready) else None
        lane = plan.get("hb_ue")
        self.cur_hb_ue = lane
        d.hb_ue_valid.value = int(lane is not None)
        d.hb_ue_info.value = 0 if lane is None else self._info(lane, 0)
        ue = [0] * geo.NBANK
        for b, (_, _, flips) in self.cur_rst.items():
            ue[b] = sum(1 << l for l, f in enumerate(flips) if popcount(f) == 2)
        d.hb_rst_ue.value = self._pack(ue, geo.nlanes)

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
        geo = self.geo
        exp_ce = set()
        for due, ce, _ in self.fault_chk:
            if due == self.cycle:
                exp_ce |= ce
        self.fault_chk = deque(e for e in self.fault_chk if e[0] > self.cycle)
        valid = self._get("ecc_ce_valid")
        assert valid == int(bool(exp_ce)), f"cycle {self.cycle}: ecc_ce valid {valid}"
        if valid:
            info = self._get("ecc_ce_info")
            assert (info >> geo.FAULT_SRC_LSB) & 7 == geo.FSRC_ECC_CE, "ecc_ce source"
            assert (info >> geo.FAULT_LANE_LSB) & 7 == min(exp_ce), "ecc_ce lane"
            self.stats["ecc_ce_reports"] += 1
        exp = self.ue_due.pop(self.cycle, None)
        valid = self._get("ecc_ue_valid")
        info = self._get("ecc_ue_info")
        want = "none" if exp is None else f"lane {exp[0]} sub {exp[1]} (info {self._info(*exp):#x})"
        msg = (f"cycle {self.cycle}: ecc_ue valid {valid} info {info:#x}, expected {want}"
               + self._trace_text())
        assert valid == int(exp is not None), msg
        if valid:
            assert info == self._info(*exp), msg
            self.reports.append((self.cycle, exp[0], exp[1]))
            self.stats["ecc_ue_reports"] += 1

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
            for slot, _, flips in self.cur_rst.values():
                written[slot] = full
                restores[slot] = sum(1 << l for l, f in enumerate(flips) if popcount(f) == 2)
        self.cur_scrub_wr = None
        if int(d.scrub_wr_gnt.value):
            slot = self._get("scrub_wr_slot")
            lane_we = self._get("scrub_wr_lane_we")
            self.cur_scrub_wr = (slot, lane_we)
            written[slot] = written.get(slot, 0) | lane_we
        rd = []
        for kind, idx, slot in reads:
            _, status = model.read(slot)
            ue = sum(1 << l for l, st in enumerate(status) if st == "ue")
            if kind == "fma":
                tag, orphan = self.cur_fma_tag[idx], 0
            else:
                tag, orphan = self.sh_tag[idx], self.sh_orphan[idx]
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
        reps = self.rm.cycle(rd, self.walk_prev, written, restores, self.cur_alloc,
                             self.cur_hb_ue, slots)
        for b in range(geo.NBANK):
            self.push_chk[b] = None
            self.rst_chk[b] = None
        for b in saving:
            w = per_bank[b]
            self.push_chk[b] = (w[0], w[2], model.raw(w[0]), reps[w[0]])
            self.stats["saves"] += 1
        if not busy:
            for b, (slot, _, _) in self.cur_rst.items():
                self.rst_chk[b] = (slot, reps[slot])
        if self.rm.out is not None:
            self.ue_due[self.cycle + 1] = self.rm.out
        self.err_snap = dict(model.err)
        ev = [f"{k}{i}:s{s}/t{t}{'/orph' if o else ''}{f'/ue{u:x}' if u else ''}"
              for (k, i, _), (s, t, o, u) in zip(reads, rd)]
        if self.cur_alloc is not None:
            ev.append(f"alloc {self.cur_alloc}")
        if self.walk_prev is not None:
            ev.append(f"walk(t-1) s{self.walk_prev[0]}/ue{self.walk_prev[1]:x}")
        if self.cur_hb_ue is not None:
            ev.append(f"hb_ue lane {self.cur_hb_ue}")
        ev += [f"wr s{s}/{m:x}" for s, m in written.items()]
        ev += [f"rst s{s}/ue{m:x}" for s, m in restores.items()]
        ev += [f"save s{per_bank[b][0]}" for b in saving]
        self.trace.append(
            f"{self.cycle}: {' '.join(ev) or '-'} | new {len(self.rm.sources)} "
            f"pending {self.rm.pending} report@{self.cycle + 1} {self.rm.out}")
