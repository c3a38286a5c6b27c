"""Cycle-level driver and checker of the VRF test wrapper (ogv_vrf_tb_top).

Every cycle the harness drives the plan of the cycle, lets the combinational
logic settle, checks the read data of the previous cycle's granted reads, the
fault reports due and the injection status, then checks grants and write
events against the rules of the unit chapter. Expected values come from
VrfModel and the report rules below, never from the design.

A plan is a dict with any of:
  fma_rd: {port: read}            FMA read port 3p+k reads this cycle
  fma_wr: {pipe: write}           FMA pipe writes this cycle
  sh_rd:  {client: read}          new shared read request (client must be idle)
  sh_orphan: [client, ...]        held shared requests orphaned from this cycle
  ld_wr:  write                   new load write request (must be idle)
  inj:    (lane, flip)            injection request pulse
  rst:    {bank: restore}         history restore write of the bank this cycle
  hb_ue:  lane                    a restore's ECC_UE report this cycle
  alloc:  tag or None             allocation this cycle (default: automatic)
  scrub:  (en, interval)          scrubber configuration from this cycle on
where read = slot or (slot, tag, orphan), write = (slot, par, tag, [lane
words], lane_we) and restore = (slot, [lane words], [lane flip masks],
mark_we, mark): the raw words written are the encoded data with the flip
masks XORed in; mark_we and mark (lane masks: the lanes the saving write
wrote, their marks at the save) are driven as hb_rst_mark_we and
hb_rst_mark.

Read tags: without a plan entry "alloc" the harness allocates one tag per
cycle (the index counts through the completion-queue depth, the wrap bit
toggles at each turn), and a read given as a slot takes the tag allocated in
the previous cycle: the reads requested in one cycle are one instruction,
allocated just before them.

ECC_UE reports (register file chapter, Fault reports): per completion-queue
index a reported bit, cleared at the end of a cycle that allocates the index,
set at the end of a cycle in which a read of that tag that is not orphaned
returns an uncorrectable lane word (the allocation wins). In a read's data
cycle every tag whose bit is clear and whose reads return an uncorrectable
word makes one new report, and so do a scrubber walk read that returns one
and a restore report; a cycle's new reports leave from the next cycle, one a
cycle, new ones first, a pending count for the rest. A report cycle with new
ones carries the lowest uncorrectable lane among those reports' reads, walk
read and restore (sub set when the walk read is the only source); a cycle
that only drains the count repeats the info of the last one with new reports.

History saves: a granted write whose tag index has its bit set in hb_save
saves its old word; the push of the next cycle is checked (slot, tag, raw old
word, old_rep on the bank interface and push_rep) against the model. The save
mark follows the bank write interface: a read of slot w addressed in cycle t
that is not orphaned reports in t+1; its uncorrectable lanes mark w unless
the lane is written in t or t+1; every write of a lane word clears its mark;
a restore write puts back the marks of the save: the mark of a lane in
mark_we becomes that lane's bit of mark, and a lane outside mark_we keeps
its mark as if it were not written (a read's mark of it is not suppressed);
a save in cycle t returns the mark as of t, the reports formed in t (reads of
t-1 whose lane was not written in t-1) and the reports of the reads of w in
t.

Scrubber walk reads (scrub_en set by a test) are seen from SCRUB_STATUS.POS,
which advances in the cycle after the walk read's grant; they report and mark
like any read. The harness models walk reads of words without corrected
errors only (no write-back queue), and a test that enables the scrubber
issues no shared read while it runs.
"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model import secded
from vrf_geometry import VrfGeometry
from vrf_model import VrfModel

SCRUB_POS_LSB = 97  # scrub_status_t: pos is the top field (16 bits of 113)
SCRUB_POS_W = 16


class VrfHarness:
    """Drives the flat ports of ogv_vrf_tb_top and checks every cycle."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.geo = VrfGeometry.from_env()
        self.model = VrfModel(self.geo)
        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.cycle = 0
        self.stats = Counter()
        self.sh_held = [None] * self.geo.NSH
        self.sh_wait = [0] * self.geo.NSH
        self.ld_held = None
        self.ld_wait = 0
        self.read_chk = []
        self.fault_chk = deque()
        self.inj_armed = None
        self.inj_due = None
        self.init_busy = False
        self.recent = deque(maxlen=8)
        self.last_reads = []
        self.hb_save = 0  # save bit per completion-queue index (driven each cycle)
        self.scrub_track = False  # model the scrubber's walk reads
        self.pushes = []  # (cycle, bank, slot, expected old_rep) of every checked push
        self.sh_tag = [0] * self.geo.NSH  # tag and orphan bit of each held request
        self.sh_orphan = [0] * self.geo.NSH
        self.alloc_next = 0  # automatic allocations: index count, wrap bit above it
        self.cur_tag = 0  # the tag the automatic allocation gave in the previous cycle
        self._hist_reset()
        self._ue_reset()

    def _ue_reset(self):
        self.rec = [False] * self.geo.cq_depth  # reported bit per queue index
        self.prev_reads = []  # (slot, tag, orphan, ue mask) granted last cycle
        self.ue_due = {}  # cycle -> (new reports, lane mask, sub)
        self.ue_pend = 0
        self.ue_last = None  # (lane, sub) of the last report cycle with new reports
        self.walk_ue = 0  # uncorrectable lanes of a walk read returning this cycle

    def _hist_reset(self):
        self.push_chk = [None] * self.geo.NBANK
        self.rd_ue_prev = {}  # slot -> qualifying UE lanes of the reads of last cycle
        self.written_prev = {}  # slot -> lanes written last cycle
        self.err_prev = {}  # the model's flip masks before last cycle's writes
        self.scrub_pos = None

    # ------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------
    def _idle_inputs(self):
        d = self.dut
        for name in (
            "fma_rd_req", "fma_rd_slot", "sh_rd_req", "sh_rd_slot",
            "fma_wr_req", "fma_wr_slot", "fma_wr_par", "fma_wr_tag",
            "fma_wr_data", "fma_wr_lane_we", "ld_wr_req", "ld_wr_slot",
            "ld_wr_par", "ld_wr_tag", "ld_wr_data", "ld_wr_lane_we",
            "inj_valid", "inj_lane", "inj_flip", "scrub_en", "scrub_interval",
            "hb_save", "hb_rst_valid", "hb_rst_slot", "hb_rst_word",
            "fma_rd_tag", "fma_rd_orphan", "sh_rd_tag", "sh_rd_orphan",
            "alloc_valid", "alloc_ready", "alloc_tag", "hb_rst_mark_we", "hb_rst_mark",
            "hb_ue_valid", "hb_ue_lane",
        ):
            getattr(d, name).value = 0

    async def start(self):
        """Start the clock; inputs idle."""
        self._idle_inputs()
        self.dut.rst_ni.value = 0
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await RisingEdge(self.dut.clk)

    async def reset(self, ld_during_clear=None, cycles=3):
        """Reset, then step through the VRF clear; returns its length in cycles.

        ld_during_clear: a load write held from the first cycle of the clear
        (it must not be granted before the clear ends).
        """
        await FallingEdge(self.dut.clk)
        self._idle_inputs()
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.sh_held = [None] * self.geo.NSH
        self.sh_wait = [0] * self.geo.NSH
        self.ld_held = None
        self.ld_wait = 0
        self.read_chk = []
        self.fault_chk.clear()
        self.inj_armed = None
        self.inj_due = None
        self.sh_tag = [0] * self.geo.NSH
        self.sh_orphan = [0] * self.geo.NSH
        self._hist_reset()
        self._ue_reset()
        await ReadOnly()
        assert self.dut.init_busy.value == 1, "init_busy low right after reset"
        busy = 1  # the cycle in which reset is released writes the first word
        plan = {"ld_wr": ld_during_clear} if ld_during_clear else {}
        while True:
            await self.step(plan)
            plan = {}
            if not self.init_busy:
                break
            busy += 1
        return busy

    # ------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------
    @staticmethod
    def _pack(values, width):
        v = 0
        for i, x in enumerate(values):
            v |= (x & ((1 << width) - 1)) << (i * width)
        return v

    @staticmethod
    def _field(value, idx, width):
        return (value >> (idx * width)) & ((1 << width) - 1)

    def _get(self, name):
        return int(getattr(self.dut, name).value)

    def random_words(self):
        return [self.rng.getrandbits(64) for _ in range(self.geo.nlanes)]

    def random_lane_we(self):
        nl = self.geo.nlanes
        r = self.rng.random()
        if r < 0.5:
            return (1 << nl) - 1
        if r < 0.8:  # tail: the lowest k lanes
            return (1 << self.rng.randint(1, nl)) - 1
        return self.rng.randint(1, (1 << nl) - 1)

    def random_write(self, slot):
        return (slot, self.rng.getrandbits(1), self.rng.getrandbits(self.geo.TAG_W),
                self.random_words(), self.random_lane_we())

    def random_slot(self, bank=None):
        if self.recent and self.rng.random() < 0.3:
            s = self.rng.choice(list(self.recent))
            if bank is None or VrfGeometry.bank(s) == bank:
                return s
        s = self.rng.randrange(self.geo.nslot)
        if bank is not None:
            s = (s & ~1) | bank
        return s

    def fma_bank(self, pipe):
        """Bank pipe p may use this cycle (the issue bank phase)."""
        if self.geo.nfma == 1:
            return None
        return (self.cycle + pipe) % 2

    def random_plan(self, p_rd=0.7, p_wr=0.5, p_sh=0.5, p_ld=0.4, p_inj=0.0):
        geo = self.geo
        plan = {"fma_rd": {}, "fma_wr": {}, "sh_rd": {}}
        if self.rng.random() < p_inj:
            bits = self.rng.sample(range(geo.WORD_W), self.rng.choice([1, 2]))
            plan["inj"] = (self.rng.randrange(geo.nlanes), sum(1 << b for b in bits))
        for p in range(geo.nfma):
            bank = self.fma_bank(p)
            if bank is None:
                bank_rd = self.rng.getrandbits(1)
                bank_wr = self.rng.getrandbits(1)
            else:
                bank_rd = bank_wr = bank
            if self.rng.random() < p_rd:
                for k in range(geo.NREAD_FMA):
                    if self.rng.random() < 0.8:
                        plan["fma_rd"][p * geo.NREAD_FMA + k] = self.random_slot(bank_rd)
            if self.rng.random() < p_wr:
                plan["fma_wr"][p] = self.random_write(self.random_slot(bank_wr))
        for c in range(geo.NSH):
            if self.sh_held[c] is None and self.rng.random() < p_sh:
                plan["sh_rd"][c] = self.random_slot()
        if self.ld_held is None and self.rng.random() < p_ld:
            plan["ld_wr"] = self.random_write(self.random_slot())
        return plan

    # ------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------
    async def step(self, plan=None):
        plan = plan or {}
        await FallingEdge(self.dut.clk)
        # The next requests are driven before the returning data is checked,
        # as real clients do: read data must not depend on the new requests.
        self._drive(plan)
        await ReadOnly()
        self._check_reads()
        self._check_faults()
        self._check_inj()
        self._check_push()
        self._sample(plan)
        self.cycle += 1

    async def run(self, cycles, **knobs):
        for _ in range(cycles):
            await self.step(self.random_plan(**knobs))

    async def drain(self, cycles=4):
        for _ in range(cycles):
            await self.step({})

    def _read(self, rd):
        """(slot, tag, orphan) of a plan's read entry."""
        if isinstance(rd, tuple):
            return rd
        return rd, self.cur_tag, 0

    def _drive(self, plan):
        geo, d = self.geo, self.dut
        for c, rd in plan.get("sh_rd", {}).items():
            assert self.sh_held[c] is None, f"shared client {c} busy"
            self.sh_held[c], self.sh_tag[c], self.sh_orphan[c] = self._read(rd)
            self.sh_wait[c] = 0
        for c in plan.get("sh_orphan", []):
            assert self.sh_held[c] is not None, f"test error: shared client {c} holds no request"
            self.sh_orphan[c] = 1
        if plan.get("ld_wr") is not None:
            assert self.ld_held is None, "load writer busy"
            self.ld_held = plan["ld_wr"]
            self.ld_wait = 0
        fr = {i: self._read(rd) for i, rd in plan.get("fma_rd", {}).items()}
        self.cur_fma_rd = fr
        d.fma_rd_req.value = self._pack([int(i in fr) for i in range(geo.nfp)], 1)
        d.fma_rd_slot.value = self._pack([fr[i][0] if i in fr else 0 for i in range(geo.nfp)],
                                         geo.SLOT_W)
        d.fma_rd_tag.value = self._pack([fr[i][1] if i in fr else 0 for i in range(geo.nfp)],
                                        geo.TAG_W)
        d.fma_rd_orphan.value = self._pack([fr[i][2] if i in fr else 0 for i in range(geo.nfp)],
                                           1)
        d.sh_rd_req.value = self._pack([int(s is not None) for s in self.sh_held], 1)
        d.sh_rd_slot.value = self._pack([s or 0 for s in self.sh_held], geo.SLOT_W)
        d.sh_rd_tag.value = self._pack(self.sh_tag, geo.TAG_W)
        d.sh_rd_orphan.value = self._pack(self.sh_orphan, 1)
        # Allocation of this cycle: the plan's, or the next automatic tag.
        if "alloc" in plan:
            self.cur_alloc = plan["alloc"]
        else:
            cq = geo.cq_depth
            n = self.alloc_next
            self.cur_alloc = ((n // cq) & 1) << (geo.TAG_W - 1) | (n % cq)
            self.alloc_next = (n + 1) % (2 * cq)
        d.alloc_valid.value = int(self.cur_alloc is not None)
        d.alloc_ready.value = int(self.cur_alloc is not None)
        d.alloc_tag.value = self.cur_alloc or 0
        hb = plan.get("hb_ue")
        self.cur_hb_ue = hb
        d.hb_ue_valid.value = int(hb is not None)
        d.hb_ue_lane.value = hb or 0
        fw = plan.get("fma_wr", {})
        self.cur_fma_wr = fw
        wl = [fw.get(p) for p in range(geo.nfma)]
        d.fma_wr_req.value = self._pack([int(w is not None) for w in wl], 1)
        d.fma_wr_slot.value = self._pack([w[0] if w else 0 for w in wl], geo.SLOT_W)
        d.fma_wr_par.value = self._pack([w[1] if w else 0 for w in wl], 1)
        d.fma_wr_tag.value = self._pack([w[2] if w else 0 for w in wl], geo.TAG_W)
        d.fma_wr_data.value = self._pack(
            [self._pack(w[3], 64) if w else 0 for w in wl], geo.beat_w)
        d.fma_wr_lane_we.value = self._pack([w[4] if w else 0 for w in wl], geo.nlanes)
        lw = self.ld_held
        d.ld_wr_req.value = int(lw is not None)
        d.ld_wr_slot.value = lw[0] if lw else 0
        d.ld_wr_par.value = lw[1] if lw else 0
        d.ld_wr_tag.value = lw[2] if lw else 0
        d.ld_wr_data.value = self._pack(lw[3], 64) if lw else 0
        d.ld_wr_lane_we.value = lw[4] if lw else 0
        inj = plan.get("inj")
        d.inj_valid.value = int(inj is not None)
        d.inj_lane.value = inj[0] if inj else 0
        d.inj_flip.value = inj[1] if inj else 0
        d.hb_save.value = self.hb_save
        if plan.get("scrub") is not None:
            d.scrub_en.value, d.scrub_interval.value = plan["scrub"]
        rst = plan.get("rst", {})
        self.cur_rst = rst
        assert not rst or self.inj_armed is None, "test error: restore with an armed injection"
        nb, nl, ww = geo.NBANK, geo.nlanes, geo.WORD_W
        d.hb_rst_valid.value = self._pack([int(b in rst) for b in range(nb)], 1)
        d.hb_rst_slot.value = self._pack([rst[b][0] if b in rst else 0 for b in range(nb)],
                                         geo.SLOT_W)
        raw, mark_we, mark = [], [], []
        for b in range(nb):
            if b in rst:
                slot, words, flips, m_we, m = rst[b]
                assert VrfGeometry.bank(slot) == b, "test error: restore slot in another bank"
                raw += [secded.encode(words[l]) ^ flips[l] for l in range(nl)]
                mark_we.append(m_we)
                mark.append(m)
            else:
                raw += [0] * nl
                mark_we.append(0)
                mark.append(0)
        d.hb_rst_word.value = self._pack(raw, ww)
        d.hb_rst_mark_we.value = self._pack(mark_we, nl)
        d.hb_rst_mark.value = self._pack(mark, nl)

    def _sample(self, plan):
        geo, d = self.geo, self.dut
        self.init_busy = bool(d.init_busy.value)
        busy = self.init_busy
        fr = self.cur_fma_rd
        fw = self.cur_fma_wr

        # Read grants: FMA ports always; shared ports per bank.
        fgnt = int(d.fma_rd_gnt.value)
        for i in range(geo.nfp):
            assert ((fgnt >> i) & 1) == int(i in fr), f"FMA read port {i} grant"
        sgnt = int(d.sh_rd_gnt.value)
        reads = [("fma", i, s, t, o) for i, (s, t, o) in fr.items()]
        for b in range(geo.NBANK):
            reqs = [c for c in range(geo.NSH)
                    if self.sh_held[c] is not None and VrfGeometry.bank(self.sh_held[c]) == b]
            gnts = [c for c in reqs if (sgnt >> c) & 1]
            if reqs:
                assert len(gnts) == 1, f"bank {b}: shared requests {reqs}, grants {gnts}"
            if len(reqs) > 1:
                self.stats["sh_contention"] += 1
        for c in range(geo.NSH):
            g = (sgnt >> c) & 1
            if self.sh_held[c] is None:
                assert not g, f"shared client {c} granted without request"
                continue
            if g:
                reads.append(("sh", c, self.sh_held[c], self.sh_tag[c], self.sh_orphan[c]))
                self.stats[f"sh_gnt{c}"] += 1
                self.stats["sh_wait_max"] = max(self.stats["sh_wait_max"], self.sh_wait[c])
                self.sh_held[c] = None
            else:
                self.sh_wait[c] += 1
                assert self.sh_wait[c] < geo.NSH, f"shared client {c} waited too long"

        # Expected read data: contents before this cycle's writes.
        self.read_chk = []
        ce_lanes = set()
        for kind, idx, slot, _, _ in reads:
            words, status = self.model.read(slot)
            self.read_chk.append((kind, idx, slot, words, status))
            for lane, st in enumerate(status):
                if st == "ce":
                    ce_lanes.add(lane)
            self.stats["reads"] += 1
        self.fault_chk.append((self.cycle + 2, ce_lanes))
        self.last_reads = reads

        # Write grants: FMA always; load when its bank has no FMA write.
        wgnt = int(d.fma_wr_gnt.value)
        per_bank = [None] * geo.NBANK
        for p in range(geo.nfma):
            w = fw.get(p)
            rst_b = w is not None and VrfGeometry.bank(w[0]) in self.cur_rst
            exp = int(w is not None and not busy and not rst_b)
            assert ((wgnt >> p) & 1) == exp, f"FMA writer {p} grant"
            if exp:
                b = VrfGeometry.bank(w[0])
                assert per_bank[b] is None, "test error: two FMA writes on one bank"
                per_bank[b] = w
                self.stats["fma_writes"] += 1
        lg = int(d.ld_wr_gnt.value)
        if self.ld_held is not None:
            b = VrfGeometry.bank(self.ld_held[0])
            exp = int(per_bank[b] is None and not busy and b not in self.cur_rst)
            assert lg == exp, f"load grant {lg}, expected {exp}"
            if lg:
                per_bank[b] = self.ld_held
                self.stats["ld_writes"] += 1
                self.stats["ld_wait_max"] = max(self.stats["ld_wait_max"], self.ld_wait)
                self.ld_held = None
            else:
                self.ld_wait += 1
                self.stats["ld_refused"] += 1
        else:
            assert lg == 0, "load granted without request"

        # Write events, same cycle as the write.
        ev = int(d.evt_valid.value)
        eslot = int(d.evt_slot.value)
        epar = int(d.evt_par.value)
        etag = int(d.evt_tag.value)
        for b in range(geo.NBANK):
            w = per_bank[b]
            assert ((ev >> b) & 1) == int(w is not None), f"bank {b} write event valid"
            if w is not None:
                assert self._field(eslot, b, geo.SLOT_W) == w[0], f"bank {b} event slot"
                assert self._field(epar, b, 1) == w[1], f"bank {b} event par"
                assert self._field(etag, b, geo.TAG_W) == w[2], f"bank {b} event tag"

        self._sample_hist(reads, per_bank)
        self._sample_ue(reads)

        # Apply writes; an armed injection goes to the lowest bank writing its lane.
        applied = False
        for b in range(geo.NBANK):
            w = per_bank[b]
            if w is None:
                continue
            flip_lane, flip = None, 0
            if self.inj_armed and not applied and (w[4] >> self.inj_armed[0]) & 1:
                flip_lane, flip = self.inj_armed
                applied = True
                self.stats["inj_applied"] += 1
            self.model.write(w[0], w[3], w[4], flip_lane, flip)
            self.recent.append(w[0])
        for b, (slot, words, flips, m_we, m) in self.cur_rst.items():
            if not busy:
                self.model.write_raw(slot, words, flips, m_we, m)
                self.recent.append(slot)
                self.stats["restores"] += 1
        if self.cur_scrub_wr is not None:
            slot, lane_we = self.cur_scrub_wr
            self.model.write(slot, list(self.model.mem[slot]), lane_we)
            self.stats["scrub_writes"] += 1
        if applied:
            self.inj_armed = None
            self.inj_due = self.cycle + 1
        inj = plan.get("inj")
        if inj is not None and inj[0] < geo.nlanes:
            self.inj_armed = inj

    def _sample_hist(self, reads, per_bank):
        """Save marks and expected pushes of this cycle (before its writes)."""
        geo, d, model = self.geo, self.dut, self.model
        busy = self.init_busy
        # Lanes written this cycle, by any writer, as the marks see them: a
        # restore write's lanes outside its mark_we count as not written.
        written = {}
        for w in per_bank:
            if w is not None:
                written[w[0]] = written.get(w[0], 0) | w[4]
        if not busy:
            for slot, _, _, m_we, _ in self.cur_rst.values():
                written[slot] = written.get(slot, 0) | m_we
        self.cur_scrub_wr = None
        if int(d.scrub_wr_gnt.value):
            slot = self._get("scrub_wr_slot")
            lane_we = self._get("scrub_wr_lane_we")
            self.cur_scrub_wr = (slot, lane_we)
            written[slot] = written.get(slot, 0) | lane_we
        # UE lanes of this cycle's reads that are not orphaned (their report
        # is formed next cycle).
        rd_ue = {}
        for _, _, slot, _, orphan in reads:
            if orphan:
                continue
            _, status = model.read(slot)
            m = sum(1 << l for l, st in enumerate(status) if st == "ue")
            if m:
                rd_ue[slot] = rd_ue.get(slot, 0) | m
        # Reports formed this cycle: last cycle's instruction reads, and a
        # walk read granted last cycle (POS has moved).
        formed = dict(self.rd_ue_prev)
        self.walk_ue = 0
        if self.scrub_track:
            pos = self._field(self._get("scrub_status"), 0, SCRUB_POS_LSB + SCRUB_POS_W)
            pos >>= SCRUB_POS_LSB
            if self.scrub_pos is not None and pos != self.scrub_pos:
                slot = self.scrub_pos
                assert pos == (slot + 1) % geo.nslot, f"scrub POS {slot} to {pos}"
                ue, ce = 0, 0
                for lane in range(geo.nlanes):
                    n = bin(self.err_prev.get((slot, lane), 0)).count("1")
                    ue |= int(n == 2) << lane
                    ce |= int(n == 1) << lane
                assert not ce, "test error: walk read of a corrected word (not modelled)"
                q = ue & ~self.written_prev.get(slot, 0)
                if q:
                    formed[slot] = formed.get(slot, 0) | q
                self.walk_ue = ue
                self.stats["walk_reads"] += 1
            self.scrub_pos = pos
        # Saves of this cycle: the push of the next cycle.
        for b in range(geo.NBANK):
            w = per_bank[b]
            self.push_chk[b] = None
            if w is None or not (self.hb_save >> (w[2] & (geo.MAX_CQ - 1))) & 1:
                continue
            slot = w[0]
            rep = model.mark[slot] | formed.get(slot, 0) | rd_ue.get(slot, 0)
            self.push_chk[b] = (slot, w[2], model.raw(slot), rep)
            self.stats["saves"] += 1
        # Marks at the end of this cycle: reports formed now, unless the lane
        # is written now (the writes then clear their lanes).
        for slot, m in formed.items():
            model.mark[slot] |= m & ~written.get(slot, 0)
        self.rd_ue_prev = {s: m & ~written.get(s, 0) for s, m in rd_ue.items()}
        self.written_prev = written
        self.err_prev = dict(model.err)

    def _sample_ue(self, reads):
        """ECC_UE reports formed this cycle (the data cycle of last cycle's
        reads), then the record's update and this cycle's reads for the next."""
        cq = self.geo.cq_depth
        ue_tag = {}  # queue index -> lanes of its reads that are not orphaned
        for _, tag, orphan, ue in self.prev_reads:
            if ue and not orphan:
                x = tag % cq
                ue_tag[x] = ue_tag.get(x, 0) | ue
        new = [x for x in ue_tag if not self.rec[x]]
        lanes = 0
        for x in new:
            lanes |= ue_tag[x]
        n = len(new)
        if self.walk_ue:
            n += 1
            lanes |= self.walk_ue
        if self.cur_hb_ue is not None:
            n += 1
            lanes |= 1 << self.cur_hb_ue
        if n:
            sub = int(bool(self.walk_ue) and not new and self.cur_hb_ue is None)
            self.ue_due[self.cycle + 1] = (n, lanes, sub)
            self.stats["ue_new_reports"] += n
        for x in ue_tag:
            self.rec[x] = True
        if self.cur_alloc is not None:
            self.rec[self.cur_alloc % cq] = False
            self.cur_tag = self.cur_alloc
        self.prev_reads = []
        for _, _, slot, tag, orphan in reads:
            _, status = self.model.read(slot)
            ue = sum(1 << l for l, st in enumerate(status) if st == "ue")
            self.prev_reads.append((slot, tag, orphan, ue))

    def _check_push(self):
        geo = self.geo
        valid = self._get("hb_push_valid")
        slots, tags = self._get("hb_push_slot"), self._get("hb_push_tag")
        words, reps = self._get("hb_push_word"), self._get("hb_push_rep")
        old_rep = self._get("bank_old_rep")
        for b in range(geo.NBANK):
            exp = self.push_chk[b]
            where = f"cycle {self.cycle} bank {b}"
            assert ((valid >> b) & 1) == int(exp is not None), f"{where}: push valid"
            if exp is None:
                continue
            slot, tag, raw, rep = exp
            assert self._field(slots, b, geo.SLOT_W) == slot, f"{where}: push slot"
            assert self._field(tags, b, geo.TAG_W) == tag, f"{where}: push tag"
            for lane in range(geo.nlanes):
                got = self._field(words, b * geo.nlanes + lane, geo.WORD_W)
                assert got == raw[lane], (
                    f"{where} slot {slot} lane {lane}: old word {got:#020x}, "
                    f"expected {raw[lane]:#020x}")
            got_bank = self._field(old_rep, b, geo.nlanes)
            got_push = self._field(reps, b, geo.nlanes)
            assert got_bank == rep, (
                f"{where} slot {slot}: old_rep {got_bank:#x}, expected {rep:#x}")
            assert got_push == rep, (
                f"{where} slot {slot}: push_rep {got_push:#x}, expected {rep:#x}")
            self.pushes.append((self.cycle, b, slot, rep))
            if rep:
                self.stats["saves_marked"] += 1
            self.push_chk[b] = None

    def _check_reads(self):
        geo = self.geo
        data = {"fma": self._get("fma_rd_data"), "sh": self._get("sh_rd_data")}
        ce = {"fma": self._get("fma_rd_ce"), "sh": self._get("sh_rd_ce")}
        ue = {"fma": self._get("fma_rd_ue"), "sh": self._get("sh_rd_ue")}
        seen = {("fma", i): False for i in range(geo.nfp)}
        seen.update({("sh", c): False for c in range(geo.NSH)})
        for kind, idx, slot, words, status in self.read_chk:
            seen[(kind, idx)] = True
            beat = self._field(data[kind], idx, geo.beat_w)
            for lane in range(geo.nlanes):
                got = self._field(beat, lane, 64)
                g_ce = (ce[kind] >> (idx * geo.nlanes + lane)) & 1
                g_ue = (ue[kind] >> (idx * geo.nlanes + lane)) & 1
                st = status[lane]
                where = f"{kind} port {idx} slot {slot} lane {lane} cycle {self.cycle}"
                assert g_ce == int(st == "ce"), f"{where}: ce {g_ce}, expected {st}"
                assert g_ue == int(st == "ue"), f"{where}: ue {g_ue}, expected {st}"
                if st != "ue":
                    assert got == words[lane], (
                        f"{where}: data {got:#018x}, expected {words[lane]:#018x}")
                if st == "ce":
                    self.stats["ce_reads"] += 1
                if st == "ue":
                    self.stats["ue_reads"] += 1
        # Ports without a read in the previous cycle report no error.
        for (kind, idx), was in seen.items():
            if not was:
                m = ((1 << geo.nlanes) - 1) << (idx * geo.nlanes)
                assert (ce[kind] & m) == 0 and (ue[kind] & m) == 0, (
                    f"{kind} port {idx}: error status without a read")
        self.read_chk = []

    def _check_faults(self):
        geo = self.geo
        exp_ce = set()
        for due, c in self.fault_chk:
            if due == self.cycle:
                exp_ce |= c
        self.fault_chk = deque(e for e in self.fault_chk if e[0] > self.cycle)
        valid = self._get("ecc_ce_valid")
        assert valid == int(bool(exp_ce)), f"cycle {self.cycle}: ecc_ce valid {valid}"
        if valid:
            info = self._get("ecc_ce_info")
            src_got = (info >> geo.FAULT_SRC_LSB) & 7
            lane_got = (info >> geo.FAULT_LANE_LSB) & 7
            assert src_got == geo.FSRC_ECC_CE, f"ecc_ce source {src_got}"
            assert lane_got == min(exp_ce), f"ecc_ce lane {lane_got}, expected {min(exp_ce)}"
            self.stats["ecc_ce_reports"] += 1
        # ECC_UE: this cycle's new reports first, then the pending ones.
        n, lanes, sub = self.ue_due.pop(self.cycle, (0, 0, 0))
        if n:
            lane = (lanes & -lanes).bit_length() - 1
            self.ue_last = (lane, sub)
            self.ue_pend += n - 1
            self.stats["ue_pend_max"] = max(self.stats["ue_pend_max"], self.ue_pend)
            exp = True
        elif self.ue_pend:
            self.ue_pend -= 1
            exp = True
        else:
            exp = False
        valid = self._get("ecc_ue_valid")
        assert valid == int(exp), (
            f"cycle {self.cycle}: ecc_ue valid {valid}, expected {int(exp)} "
            f"(new {n}, pending {self.ue_pend})")
        if valid:
            info = self._get("ecc_ue_info")
            src_got = (info >> geo.FAULT_SRC_LSB) & 7
            lane_got = (info >> geo.FAULT_LANE_LSB) & 7
            sub_got = info & 1
            assert src_got == geo.FSRC_ECC_UE, f"ecc_ue source {src_got}"
            assert (lane_got, sub_got) == self.ue_last, (
                f"cycle {self.cycle}: ecc_ue lane {lane_got} sub {sub_got}, "
                f"expected {self.ue_last}")
            self.stats["ecc_ue_reports"] += 1

    def _check_inj(self):
        got = self._get("inj_applied")
        exp = int(self.inj_due == self.cycle)
        assert got == exp, f"cycle {self.cycle}: inj_applied {got}, expected {exp}"
