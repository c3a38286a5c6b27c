"""Handshake probe: samples the top-level handshakes every core clock cycle and
keeps the cycle counts the performance checks and the hang watchdog need
(s_cmd beats, m_rsp beats, AR and R handshakes, last cycle of progress)."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


class OgvProbe(uvm_component):
    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.dut = dut
        self.clear()
        self.cycle = 0
        self.last_progress = 0

    def clear(self):
        """Start a new measurement window."""
        self.cmd_cycles = []
        self.rsp_cycles = []
        self.ar_cycles = []
        self.r_cycles = []
        self.cmd_stalls = 0  # cycles with s_cmd TVALID high and TREADY low

    async def run_phase(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if _hi(d.s_cmd_tvalid):
                if _hi(d.s_cmd_tready):
                    self.cmd_cycles.append(c)
                    self.last_progress = c
                else:
                    self.cmd_stalls += 1
            if _hi(d.m_rsp_tvalid) and _hi(d.m_rsp_tready):
                self.rsp_cycles.append(c)
                self.last_progress = c
            if _hi(d.m_axi_arvalid) and _hi(d.m_axi_arready):
                self.ar_cycles.append(c)
                self.last_progress = c
            if _hi(d.m_axi_rvalid) and _hi(d.m_axi_rready):
                self.r_cycles.append(c)
                self.last_progress = c
            if _hi(d.m_axi_wvalid) and _hi(d.m_axi_wready):
                self.last_progress = c
