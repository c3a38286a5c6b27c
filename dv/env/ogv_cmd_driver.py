"""Command driver: AxiStreamSource on s_cmd (64-bit beats, TLAST frames a command)
with random gaps. Every frame is published on ap, in program order, in the same
step as it enters the stream source's queue (the driver first waits for room),
so that a reset, which empties the queue and the scoreboard's expectations
together (flush()), leaves the two consistent; the scoreboard runs the model on
each published frame."""

import logging

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource
from pyuvm import uvm_analysis_port, uvm_driver

from .ogv_tb_cfg import pause_gen


class OgvCmdDriver(uvm_driver):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.source = None
        self.sent = 0

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(self.dut, "s_cmd"),
                                      self.dut.clk, self.dut.rst_ni,
                                      reset_active_level=False, byte_lanes=1)
        self.source.queue_occupancy_limit_frames = 4
        self.source.log.setLevel(logging.WARNING)
        self.set_gap(self.cfg.cmd_gap)

    def set_gap(self, prob):
        if prob > 0:
            self.source.set_pause_generator(pause_gen(self.cfg.rng("cmd"), prob))
        else:
            self.source.clear_pause_generator()
            self.source.pause = False

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            while self.source.full():
                await RisingEdge(self.dut.clk)
            self.ap.write(item)
            self.source.send_nowait(AxiStreamFrame(tdata=list(item.frame)))
            self.sent += 1
            self.seq_item_port.item_done()

    def flush(self):
        """Reset: drop the frames queued and not yet sent (their expectations
        are dropped by the scoreboard at the same time)."""
        self.source.clear()

    async def idle(self):
        await self.source.wait()
