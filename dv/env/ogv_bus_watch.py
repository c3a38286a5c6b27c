"""Bus watch for the trap tests: samples, every core clock cycle, the AXI
write and read address channels, the strobed bytes of every W beat, the R
beats, the B responses, the responses on m_rsp, and three internal points
named in the specification (the store path's scoreboard read events
``sb_st.evt_*``, one per store-data beat taken from the VRF or from a result
bus and per index beat of an indexed store; the commit broadcast's
``ctl.flush``; the VRF bank write ports ``bank_wr[b]``, slot = word address x
banks + b), with the cycle of each event. The tests use it to
check that a FLUSHED store never reaches AW or W, and to place or confirm the
timing their scenarios need (a store that read data before a trap, R beats
in flight across a flush). Counts restart with clear()."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


class OgvBusWatch(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.errors = []
        self.clear()

    def clear(self):
        self.aw = []          # (cycle, addr, beats, size)
        self.w_bytes = []     # (cycle, byte address) of every strobed W byte
        self.ar = []          # (cycle, addr, beats)
        self.r = []           # (cycle, rid, rresp)
        self.st_reads = []    # (cycle, slot) of store-path read events
        self.flushes = []     # cycles with ctl.flush high
        self.rsp = []         # (cycle, 128-bit word) of m_rsp beats
        self.b = []           # (cycle, bresp)
        self.vrf_wr = []      # (cycle, slot) of VRF bank writes
        self._aws = []
        self._wq = []
        self._cur = None

    async def run_phase(self):
        d = self.dut
        bb = self.cfg.geom.beat_bytes
        sb_st = d.sb_st
        ctl = d.ctl
        nbank = 2
        banks = [d.bank_wr[b] for b in range(nbank)]
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if not _hi(d.rst_ni):
                self._aws = []
                self._wq = []
                self._cur = None
                continue
            if _hi(d.m_axi_awvalid) and _hi(d.m_axi_awready):
                addr = int(d.m_axi_awaddr.value)
                size = 1 << int(d.m_axi_awsize.value)
                beats = int(d.m_axi_awlen.value) + 1
                self.aw.append((c, addr, beats, size))
                self._aws.append([addr - addr % size, size])
            if _hi(d.m_axi_wvalid) and _hi(d.m_axi_wready):
                self._wq.append((c, int(d.m_axi_wstrb.value), _hi(d.m_axi_wlast)))
            while self._wq and (self._cur is not None or self._aws):
                wc, strb, wl = self._wq.pop(0)
                if self._cur is None:
                    self._cur = self._aws.pop(0)
                lane0 = self._cur[0] - self._cur[0] % bb
                for b in range(bb):
                    if strb >> b & 1:
                        self.w_bytes.append((wc, lane0 + b))
                self._cur[0] += self._cur[1]
                if wl:
                    self._cur = None
            if _hi(d.m_axi_arvalid) and _hi(d.m_axi_arready):
                self.ar.append((c, int(d.m_axi_araddr.value), int(d.m_axi_arlen.value) + 1))
            if _hi(d.m_axi_rvalid) and _hi(d.m_axi_rready):
                self.r.append((c, int(d.m_axi_rid.value), int(d.m_axi_rresp.value)))
            if _hi(sb_st.evt_valid):
                self.st_reads.append((c, int(sb_st.evt_slot.value)))
            if _hi(ctl.flush):
                self.flushes.append(c)
            if _hi(d.m_axi_bvalid) and _hi(d.m_axi_bready):
                self.b.append((c, int(d.m_axi_bresp.value)))
            for b, bw in enumerate(banks):
                if _hi(bw.valid):
                    self.vrf_wr.append((c, int(bw.addr.value) * nbank + b))
            if _hi(d.m_rsp_tvalid) and _hi(d.m_rsp_tready):
                self.rsp.append((c, int(d.m_rsp_tdata.value)))

    # ------------------------------------------------------------------ queries
    def w_unmatched(self):
        """Errors for W beats still waiting for an AW handshake (AXI4 lets a
        W beat go before its AW; every one must be followed by its AW)."""
        return [f"cycle {c}: W beat never followed by its AW" for c, _, _ in self._wq]

    def written_in(self, lo, hi):
        """Byte addresses in [lo, hi) written by any W beat so far."""
        return sorted({a for _, a in self.w_bytes if lo <= a < hi})

    def aw_in(self, lo, hi):
        """AW handshakes whose burst starts in [lo, hi)."""
        return [x for x in self.aw if lo <= x[1] < hi]

    def writes_to(self, slots, lo=0, hi=None):
        """VRF writes (cycle, slot) to any of slots in cycles [lo, hi)."""
        return [(c, s) for c, s in self.vrf_wr
                if s in slots and c >= lo and (hi is None or c < hi)]

    def rsp_cycle(self, htag):
        """Cycle of the first response with host tag htag, or None."""
        for c, w in self.rsp:
            if (w >> 16) & 0xFFFF == htag:
                return c
        return None
