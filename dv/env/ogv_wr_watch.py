"""Write watch of the flush tests: samples, every core clock cycle, the
commit broadcast's ``ctl.flush``, the writeback network's writer ports
(``fma_wr[i]``, ``ld_wr``, ``div_wr``, ``misc_wr``: req, gnt, slot), the VRF
bank writes ``bank_wr[b]`` (slot = word address x banks + b) marked when the
bank's history restore writes in that cycle (``hb.rst_valid[b]``), the store
path's scoreboard read events ``sb_st.evt_*`` and the responses on m_rsp,
all on one cycle count (writeback network chapter, Writers and arbitration;
commit chapter, Trap sequence). Counts restart with clear()."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

NBANK = 2


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


def _int(sig):
    v = sig.value
    return int(v) if v.is_resolvable else 0


class OgvWrWatch(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.clear()

    def clear(self):
        self.flushes = []   # cycles with ctl.flush high
        self.writes = []    # (cycle, slot, restore) of every VRF bank write
        self.reqs = []      # (cycle, writer, slot, gnt) of every writer request
        self.st_reads = []  # (cycle, slot) of store-path read events
        self.rsp = []       # (cycle, host tag, status) of m_rsp beats

    async def run_phase(self):
        d = self.dut
        nfma = self.cfg.geom.nfma
        names = [f"fma{i}" for i in range(nfma)] + ["ld", "div", "misc"]
        ports = [d.fma_wr[i] for i in range(nfma)] + [d.ld_wr, d.div_wr, d.misc_wr]
        writers = list(zip(names, ports))
        banks = [d.bank_wr[b] for b in range(NBANK)]
        rst_valid = d.hb.rst_valid
        flush = d.ctl.flush
        sb_st = d.sb_st
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if not _hi(d.rst_ni):
                continue
            if _hi(flush):
                self.flushes.append(c)
            rst = None
            for b, bw in enumerate(banks):
                if _hi(bw.valid):
                    if rst is None:
                        rst = _int(rst_valid)
                    self.writes.append((c, _int(bw.addr) * NBANK + b, bool(rst >> b & 1)))
            for n, p in writers:
                if _hi(p.req):
                    self.reqs.append((c, n, _int(p.slot), _hi(p.gnt)))
            if _hi(sb_st.evt_valid):
                self.st_reads.append((c, _int(sb_st.evt_slot)))
            if _hi(d.m_rsp_tvalid) and _hi(d.m_rsp_tready):
                w = _int(d.m_rsp_tdata)
                self.rsp.append((c, (w >> 16) & 0xFFFF, w & 7))

    # ------------------------------------------------------------------ queries
    def rsp_cycle(self, htag):
        """Cycle of the first response with host tag htag, or None."""
        for c, h, _ in self.rsp:
            if h == htag:
                return c
        return None

    def dest_writes(self, slots):
        """(cycle, slot) of the writes to slots that are not history restores."""
        return [(c, s) for c, s, r in self.writes if s in slots and not r]
