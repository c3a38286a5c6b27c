"""Fault monitor: samples, every core clock cycle, the registered fault report
valid of chosen ogv_top fault interfaces (wdog_fault, tmo_fault, ecc_ce,
ecc_ue: ``<name>.valid``), the AR handshake, AWVALID, ``fault_level_o`` and
``irq_fault_o``, and keeps the cycle numbers (OgvProbe.cycle) of every
report, of every AR and of the first cycle each output reached a value."""

import cocotb
from cocotb.triggers import RisingEdge


def sig_val(sig):
    v = sig.value
    return int(v) if v.is_resolvable else -1


class OgvFaultMon:
    def __init__(self, dut, probe, names):
        self.dut = dut
        self.probe = probe
        self.sigs = {}
        self.missing = []
        self.on_report = {}  # name -> callable(cycle), called once in the cycle of a report
        for n in names:
            try:
                self.sigs[n] = getattr(dut, n).valid
            except AttributeError:
                self.missing.append(n)
        self.clear()

    def clear(self):
        self.reports = {n: [] for n in self.sigs}
        self.ar = []
        self.awvalid = []  # cycles with AWVALID high
        self.level_at = {}  # level -> first cycle fault_level_o was at least that
        self.irq_at = None

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            for n, s in self.sigs.items():
                if sig_val(s) == 1:
                    self.reports[n].append(c)
                    hook = self.on_report.pop(n, None)
                    if hook is not None:
                        hook(c)
            if sig_val(d.m_axi_arvalid) == 1 and sig_val(d.m_axi_arready) == 1:
                self.ar.append(c)
            if sig_val(d.m_axi_awvalid) == 1:
                self.awvalid.append(c)
            lvl = sig_val(d.fault_level_o)
            for k in range(1, 4):
                if lvl >= k and k not in self.level_at:
                    self.level_at[k] = c
            if self.irq_at is None and sig_val(d.irq_fault_o) == 1:
                self.irq_at = c
