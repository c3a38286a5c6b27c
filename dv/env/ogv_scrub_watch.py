"""Scrub watch: samples, every core clock cycle, the register file's bank read
and write ports and the ECC fault reports, so that the scrubber tests can
time their stimulus from a scrub read and check what the scrubber wrote.

- Scrub reads: the scrubber reads on a bank's shared port (register file
  chapter, Scrubber, Read) in a cycle in which no shared client is granted on
  that bank; a shared-port read (``u_vrf.g_bank[b].u_bank.re_i`` at the
  shared port index) without a granted ``sh_rd[k]`` of that bank is the
  scrubber's, slot = word address x 2 + bank.
- Bank writes: ``bank_wr[b]`` (valid, addr, lane_we), slot = addr x 2 + b,
  with the lanes written; restores are marked (``hb.rst_valid``).
- Instruction writes: the bank writes that carry a write event
  (``wr_evt[b].valid`` in the write cycle). Every listed writer's write makes
  one; the scrubber's write-back, a restore and the clear make none
  (writeback network chapter, Writers and arbitration; Write events).
- ECC reports: the top level's ``ecc_ce`` and ``ecc_ue`` fault interfaces
  (valid, info).

These are observation points only: every expected value comes from the
model and the specification."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

NBANK = 2


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


def _int(sig):
    v = sig.value
    return int(v) if v.is_resolvable else 0


class OgvScrubWatch(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.missing = None
        self.hooks = []  # callables(cycle, slot) called on each scrub read
        self.clear()

    def clear(self):
        self.scrub_reads = []  # (cycle, slot)
        self.writes = []       # (cycle, slot, lane mask, restore)
        self.inst_writes = []  # (cycle, slot, lane mask) of writes with a write event
        self.ce_reports = []   # cycle
        self.ue_reports = []   # cycle

    def _handles(self):
        d = self.dut
        g = self.cfg.geom
        banks = []
        for b in range(NBANK):
            bank = d.u_vrf.g_bank[b].u_bank
            banks.append((bank.re_i, bank.raddr_i))
        sh = [d.sh_rd[k] for k in range(self.nsh())]
        for p in sh:
            p.req, p.gnt, p.slot  # noqa: B018 (visibility)
        aw = (32 * (g.vlen // (64 * g.nlanes)) // NBANK - 1).bit_length()
        evt = [d.wr_evt[b].valid for b in range(NBANK)]
        return banks, sh, [d.bank_wr[b] for b in range(NBANK)], d.hb.rst_valid, aw, evt

    def nsh(self):
        return len(self.dut.sh_rd)

    async def run_phase(self):
        d = self.dut
        try:
            banks, sh, bwr, rst_valid, aw, evt = self._handles()
            ce, ue = d.ecc_ce, d.ecc_ue
        except (AttributeError, IndexError, KeyError) as exc:
            self.missing = f"scrub watch: VRF ports not visible ({exc})"
            return
        sh_port = 3  # shared port index of a bank (three FMA ports, then the shared one)
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if not _hi(d.rst_ni):
                continue
            granted = [False] * NBANK
            for p in sh:
                if _hi(p.req) and _hi(p.gnt):
                    granted[_int(p.slot) % NBANK] = True
            for b, (re, raddr) in enumerate(banks):
                if (_int(re) >> sh_port) & 1 and not granted[b]:
                    addr = (_int(raddr) >> (sh_port * aw)) & ((1 << aw) - 1)
                    slot = addr * NBANK + b
                    self.scrub_reads.append((c, slot))
                    for h in list(self.hooks):
                        h(c, slot)
            rst = None
            for b, w in enumerate(bwr):
                if _hi(w.valid):
                    if rst is None:
                        rst = _int(rst_valid)
                    self.writes.append((c, _int(w.addr) * NBANK + b, _int(w.lane_we),
                                        bool(rst >> b & 1)))
                    if _hi(evt[b]):
                        self.inst_writes.append((c, _int(w.addr) * NBANK + b, _int(w.lane_we)))
            if _hi(ce.valid):
                self.ce_reports.append(c)
            if _hi(ue.valid):
                self.ue_reports.append(c)

    # ------------------------------------------------------------------ queries
    def reads_of(self, slot, since=0):
        return [c for c, s in self.scrub_reads if s == slot and c >= since]

    def writes_of(self, slot, since=0):
        return [(c, m, r) for c, s, m, r in self.writes if s == slot and c >= since]

    def inst_writes_of(self, slot, since=0):
        """(cycle, lane mask) of the writes of slot with a write event."""
        return [(c, m) for c, s, m in self.inst_writes if s == slot and c >= since]
