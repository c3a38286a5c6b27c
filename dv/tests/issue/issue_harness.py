"""Driver and monitors of the issue/FMA-pipe harness (ogv_issue_tb).

The harness loads registers through the back door, issues FMA uops in order
(holding each until ready), records completions by tag and beat launches by
cycle, checks every VRF write against the reference model as it happens
(writes of one beat come in program order: the expected value of a beat is
the model's value after the instruction that writes it), and compares the
register file and every completion with the model once all instructions have
completed.
"""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import issue_ref as ref

CONFIGS = {0: dict(nlanes=4, nfma=2), 1: dict(nlanes=1, nfma=1)}


class IssueHarness:
    """Flat-port driver of ogv_issue_tb with its reference register file."""

    ISSUE_TIMEOUT = 500

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.config = int(os.environ.get("OGV_CONFIG", "0"))
        geo = CONFIGS[self.config]
        self.nlanes = geo["nlanes"]
        self.nfma = geo["nfma"]
        self.bw = 64 * self.nlanes
        self.bpr = 2
        self.rf = ref.RegFile(self.nlanes, self.bpr)
        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.cycle = 0
        self.issued = []  # instruction dicts in program order
        self.expect = {}  # index -> (flags, trap, elem)
        self.cpls = {}  # tag -> list of (flags, trap, elem, mcheck)
        self.launches = []  # (cycle, pipe, slot)
        self.stalls = 0
        self.wr_expect = collections.defaultdict(collections.deque)  # slot -> (idx, value)
        self.wr_errors = []
        self.writes = 0

    async def start(self):
        d = self.dut
        for name in ("uop_valid_i", "uop_unit_i", "uop_funct_i", "uop_fmt_i", "uop_widen_i",
                     "uop_vscalar_i", "uop_rm_i", "uop_trap_en_i", "uop_vd_i", "uop_vs1_i",
                     "uop_vs2_i", "uop_rd_vd_i", "uop_rd_vs1_i", "uop_rd_vs2_i", "uop_wr_vd_i",
                     "uop_scalar_i", "uop_vl_i", "uop_src_beats_i", "uop_dst_beats_i",
                     "flush_i", "init_busy_i", "bd_we_i", "bd_slot_i", "bd_wdata_i"):
            getattr(d, name).value = 0
        d.alloc_ready_i.value = 1
        d.rst_ni.value = 0
        # Reset is low before the first clock edge (the state is random until
        # then, and so are the bound checkers' inputs).
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for _ in range(4):
            await RisingEdge(d.clk)
        d.rst_ni.value = 1
        cocotb.start_soon(self._monitor())
        # The behavioural register file starts unknown: clear it (the VRF of
        # the unit is cleared after reset the same way).
        for r in range(32):
            await self.load_reg(r, 0)

    async def _monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            self.cycle += 1
            cv = int(d.cpl_valid_o.value)
            bv = int(d.beat_o.value)
            for p in range(self.nfma):
                if (cv >> p) & 1:
                    tag = (int(d.cpl_tag_o.value) >> (5 * p)) & 31
                    fl = (int(d.cpl_flags_o.value) >> (5 * p)) & 31
                    tr = (int(d.cpl_trap_o.value) >> p) & 1
                    mc = (int(d.cpl_mcheck_o.value) >> p) & 1
                    el = (int(d.cpl_elem_o.value) >> (16 * p)) & 0xFFFF
                    self.cpls.setdefault(tag, []).append((fl, tr, el, mc))
                if (bv >> p) & 1:
                    slot = (int(d.beat_slot_o.value) >> (7 * p)) & 127
                    self.launches.append((self.cycle, p, slot))
            if int(d.stall_o.value):
                self.stalls += 1
            wv = int(d.wr_valid_o.value)
            if wv:
                self._check_writes(wv)

    def _check_writes(self, wv):
        d = self.dut
        slots = int(d.wr_slot_o.value)
        data = int(d.wr_data_o.value)
        we = int(d.wr_we_o.value)
        for p in range(self.nfma):
            if not (wv >> p) & 1:
                continue
            s = (slots >> (7 * p)) & 127
            word = (data >> (self.bw * p)) & ((1 << self.bw) - 1)
            lanes = (we >> (self.nlanes * p)) & ((1 << self.nlanes) - 1)
            q = self.wr_expect.get(s)
            if not q:
                self.wr_errors.append(f"cycle {self.cycle}: pipe {p} wrote slot {s}, no write due")
                continue
            idx, exp = q.popleft()
            for lane in range(self.nlanes):
                if (lanes >> lane) & 1:
                    got_w = (word >> (64 * lane)) & (2**64 - 1)
                    exp_w = (exp >> (64 * lane)) & (2**64 - 1)
                    if got_w != exp_w:
                        self.wr_errors.append(
                            f"cycle {self.cycle}: slot {s} lane {lane} written {got_w:#018x}, "
                            f"expected {exp_w:#018x} (instruction {idx}: {self.text(idx)})")

    def expect_writes(self, idx, ins):
        """Queue the beats instruction idx writes with the model's values."""
        dbeats = ins["dst_beats"]
        for k in range(dbeats):
            s = ins["vd"] * self.bpr + k
            self.wr_expect[s].append((idx, self.rf.slots[s]))

    def clear_writes(self):
        """Forget the writes still due (a flush kills their instructions)."""
        self.wr_expect.clear()

    # ------------------------------------------------------------------
    # Back door
    # ------------------------------------------------------------------
    async def load_reg(self, reg, value):
        """Write register reg (all its slots) in the design and the model."""
        d = self.dut
        mask = (1 << self.bw) - 1
        for k in range(self.bpr):
            s = reg * self.bpr + k
            word = (value >> (self.bw * k)) & mask
            d.bd_we_i.value = 1
            d.bd_slot_i.value = s
            d.bd_wdata_i.value = word
            await RisingEdge(d.clk)
            self.rf.slots[s] = word
        d.bd_we_i.value = 0

    async def read_slot(self, s):
        d = self.dut
        d.bd_slot_i.value = s
        await ReadOnly()
        v = int(d.bd_rdata_o.value)
        await RisingEdge(d.clk)
        return v

    # ------------------------------------------------------------------
    # Issue
    # ------------------------------------------------------------------
    def make(self, funct, fmt, vd, vs1, vs2, vl, lmul=1, rm=0, vscalar=False, scalar=0,
             trap_en=0, widen=False):
        w = ref.FMT_WIDTH[fmt]
        dw = 32 if widen else w
        return dict(funct=funct, fmt=fmt, vd=vd, vs1=vs1, vs2=vs2, vl=vl, lmul=lmul, rm=rm,
                    vscalar=vscalar, scalar=scalar, trap_en=trap_en, widen=widen,
                    src_beats=ref.beats(vl, w, self.bw), dst_beats=ref.beats(vl, dw, self.bw))

    async def issue(self, ins):
        """Drive one uop until accepted; the model executes it in program order."""
        d = self.dut
        d.uop_valid_i.value = 1
        d.uop_unit_i.value = ref.UNIT_FMA
        d.uop_funct_i.value = ins["funct"]
        d.uop_fmt_i.value = ins["fmt"]
        d.uop_widen_i.value = int(ins["widen"])
        d.uop_vscalar_i.value = int(ins["vscalar"])
        d.uop_rm_i.value = ins["rm"]
        d.uop_trap_en_i.value = ins["trap_en"]
        d.uop_vd_i.value = ins["vd"]
        d.uop_vs1_i.value = ins["vs1"]
        d.uop_vs2_i.value = ins["vs2"]
        d.uop_rd_vd_i.value = int(ins["funct"] >= ref.MACC)
        d.uop_rd_vs1_i.value = int(not ins["vscalar"])
        d.uop_rd_vs2_i.value = 1
        d.uop_wr_vd_i.value = 1
        d.uop_scalar_i.value = ins["scalar"]
        d.uop_vl_i.value = ins["vl"]
        d.uop_src_beats_i.value = ins["src_beats"]
        d.uop_dst_beats_i.value = ins["dst_beats"]
        for _ in range(self.ISSUE_TIMEOUT):
            await ReadOnly()
            ready = int(d.uop_ready_o.value)
            await RisingEdge(d.clk)
            if ready:
                break
        else:
            self.dump_state(ins)
            raise AssertionError(f"uop {len(self.issued)} not accepted in "
                                 f"{self.ISSUE_TIMEOUT} cycles (hang)")
        d.uop_valid_i.value = 0
        idx = len(self.issued)
        self.issued.append(ins)
        self.expect[idx] = ref.execute(self.rf, ins)
        self.expect_writes(idx, ins)

    async def drain(self, timeout=2000):
        """Wait until every issued instruction has completed."""
        for _ in range(timeout):
            done = sum(len(v) for v in self.cpls.values())
            if done >= len(self.issued):
                break
            await RisingEdge(self.dut.clk)
        for _ in range(4):
            await RisingEdge(self.dut.clk)

    async def check(self):
        """Compare completions and the whole register file with the model."""
        errors = list(self.wr_errors)
        for s, q in sorted(self.wr_expect.items()):
            for idx, _ in q:
                errors.append(f"slot {s}: write of instruction {idx} ({self.text(idx)}) missing")
        seen = {t: list(v) for t, v in self.cpls.items()}
        for idx, (flags, trap, elem) in self.expect.items():
            tag = idx % 32
            if not seen.get(tag):
                errors.append(f"instruction {idx} ({self.text(idx)}): no completion")
                continue
            fl, tr, el, mc = seen[tag].pop(0)
            if fl != flags or tr != int(trap) or (trap and el != elem) or mc:
                errors.append(f"instruction {idx} ({self.text(idx)}): completion flags={fl:#x} "
                              f"trap={tr} elem={el} mcheck={mc}, expected flags={flags:#x} "
                              f"trap={int(trap)} elem={elem}")
        for s in range(len(self.rf.slots)):
            got = await self.read_slot(s)
            if got != self.rf.slots[s]:
                errors.append(f"slot {s} (v{s // self.bpr} beat {s % self.bpr}): "
                              f"{got:#x} expected {self.rf.slots[s]:#x}")
        for e in errors[:20]:
            self.dut._log.error(e)
        assert not errors, f"{len(errors)} mismatches"

    def dump_state(self, ins):
        """Log the waiting uop, the last instructions and the scoreboard."""
        log = self.dut._log
        for i in range(max(0, len(self.issued) - 8), len(self.issued)):
            log.info(f"issued {i}: {self.text(i)}")
        log.info(f"waiting: {ins}")
        try:
            sb = self.dut.u_issue.u_sb
            gen = int(sb.gen_q.value)
            wr = int(sb.written_q.value)
            cnt = sb.rdcnt_q.value
            ng = 4  # generations per slot (ogv_pkg::NGEN)
            gw = 2
            cw = len(cnt) // (ng * len(self.rf.slots))
            cnt = int(cnt)
            for s in range(len(self.rf.slots)):
                cs = [(cnt >> (cw * (ng * s + p))) & ((1 << cw) - 1) for p in range(ng)]
                w = (wr >> (ng * s)) & ((1 << ng) - 1)
                if any(cs) or w != (1 << ng) - 1:
                    log.info(f"slot {s}: gen={(gen >> (gw * s)) & 3} written={w:04b} "
                             f"rdcnt={cs}")
        except AttributeError as exc:
            log.info(f"no scoreboard view: {exc}")

    def text(self, idx):
        i = self.issued[idx] if idx < len(self.issued) else None
        if i is None:
            return "?"
        return (f"{ref.FUNCT_NAMES[i['funct']]} fmt={i['fmt']} vd=v{i['vd']} vs1=v{i['vs1']} "
                f"vs2=v{i['vs2']} vl={i['vl']} lmul={i['lmul']} rm={i['rm']}")

    # ------------------------------------------------------------------
    # Operand generation
    # ------------------------------------------------------------------
    def rand_elem(self, w, bf16=False):
        """A finite value of moderate range, sometimes a special (w = 16 with
        bf16: a BF16 value, else FP16)."""
        r = self.rng.random()
        ew, mw = (8, 7) if bf16 else {64: (11, 52), 32: (8, 23), 16: (5, 10)}[w]
        bias = (1 << (ew - 1)) - 1
        sign = self.rng.getrandbits(1)
        if r < 0.03:
            return sign << (w - 1)  # zero
        if r < 0.05:
            return (sign << (w - 1)) | (((1 << ew) - 1) << mw)  # infinity
        if r < 0.06:
            return (((1 << ew) - 1) << mw) | (1 << (mw - 1))  # quiet NaN
        span = min(bias // 2, 20)
        exp = bias + self.rng.randint(-span, span)
        return (sign << (w - 1)) | (exp << mw) | self.rng.getrandbits(mw)

    def rand_reg_value(self, w, bf16=False):
        n = self.bpr * self.bw // w
        v = 0
        for i in range(n):
            v |= self.rand_elem(w, bf16) << (w * i)
        return v
