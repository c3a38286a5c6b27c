"""Response monitor: AxiStreamSink on m_rsp (128-bit beats, TLAST on every beat)
under random back-pressure; publishes each decoded response on ap."""

import logging

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamSink
from pyuvm import uvm_analysis_port, uvm_component

from model.encode import decode_rsp

from .ogv_tb_cfg import pause_gen


class OgvRspMonitor(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.errors = []
        self.count = 0

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(self.dut, "m_rsp"),
                                  self.dut.clk, self.dut.rst_ni,
                                  reset_active_level=False, byte_lanes=1)
        self.sink.log.setLevel(logging.WARNING)
        self.set_backpressure(self.cfg.rsp_bp)

    def set_backpressure(self, prob):
        if prob > 0:
            self.sink.set_pause_generator(pause_gen(self.cfg.rng("rsp"), prob))
        else:
            self.sink.clear_pause_generator()
            self.sink.pause = False

    async def run_phase(self):
        while True:
            frame = await self.sink.recv()
            if len(frame.tdata) != 1:
                self.errors.append(f"response frame of {len(frame.tdata)} beats: TLAST "
                                   "must be high on every beat")
            for word in frame.tdata:
                self.count += 1
                self.ap.write(decode_rsp(int(word)))

    async def wait_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)
