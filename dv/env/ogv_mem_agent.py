"""Memory agent: the testbench memory on m_axi (shared image of the read and
write sides), random back-pressure on AR/R/AW/W/B, random read latency,
out-of-order return (cfg.mem_order: "reorder", the default, returns read
bursts and write responses of different IDs out of order and interleaves R
beats of different IDs; "in_order" keeps AR order), an optional dependency
of AWREADY on WVALID or of WREADY on the accepted AW (cfg.wr_dep, see
OgvAxiRamWrite), and error maps for chosen read and write beats."""

import logging

from cocotbext.axi import AxiBus
from pyuvm import uvm_component

from .ogv_axi_ram_read import OgvAxiRamRead
from .ogv_axi_ram_write import OgvAxiRamWrite
from .ogv_tb_cfg import pause_gen


class OgvMemAgent(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg

    def build_phase(self):
        c = self.cfg
        self.mem = bytearray(c.mem_size)
        bus = AxiBus.from_prefix(self.dut, "m_axi")
        self.rd = OgvAxiRamRead(bus.read, self.dut.clk, self.dut.rst_ni, c.mem_size,
                                self.mem, c.rng("rdlat"), c.rd_latency, c.rd_jitter,
                                order=c.mem_order)
        self.wr = OgvAxiRamWrite(bus.write, self.dut.clk, self.dut.rst_ni, c.mem_size,
                                 self.mem, c.rng("bresp"), order=c.mem_order,
                                 wr_dep=c.wr_dep)
        self.rd.log.setLevel(logging.WARNING)
        self.wr.log.setLevel(logging.WARNING)
        self.apply_backpressure()

    def apply_backpressure(self):
        c = self.cfg
        chans = ((self.rd.ar_channel, c.ar_bp, "ar"), (self.rd.r_channel, c.r_bp, "r"),
                 (self.wr.aw_channel, c.aw_bp, "aw"), (self.wr.w_channel, c.w_bp, "w"),
                 (self.wr.b_channel, c.b_bp, "b"))
        for ch, prob, salt in chans:
            if prob > 0:
                ch.set_pause_generator(pause_gen(c.rng(salt), prob))
            else:
                ch.clear_pause_generator()
                ch.pause = False
        self.rd.latency = c.rd_latency
        self.rd.jitter = c.rd_jitter
        self.rd.order = c.mem_order
        self.wr.order = c.mem_order

    def set_read_error(self, beat_addr, resp):
        self.rd.err_map[beat_addr % self.cfg.mem_size] = resp

    def set_write_error(self, beat_addr, resp):
        self.wr.err_map[beat_addr % self.cfg.mem_size] = resp

    def order_summary(self):
        """One line: the memory's order mode and how much it reordered."""
        line = (f"memory {self.rd.order}: {self.rd.bursts} read bursts, {self.rd.reordered} "
                f"returned before an older burst of another ID, {self.rd.interleaved} R beats "
                f"interleaved, {self.wr.reordered} B responses out of order")
        if self.wr.wr_dep != "none":
            line += (f"; write dependency {self.wr.wr_dep}: {self.wr.w_early} bursts with W "
                     f"before AW, at most {self.wr.w_ahead_max} W beats ahead")
        if self.wr.holds_overtaken or self.wr.holds_expired:
            line += (f"; directed B holds: {self.wr.holds_overtaken} overtaken, "
                     f"{self.wr.holds_expired} expired")
        return line

    @property
    def protocol_errors(self):
        return self.rd.protocol_errors + self.wr.protocol_errors
