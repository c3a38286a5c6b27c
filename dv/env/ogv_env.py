"""Top-level environment: command agent (sequencer + driver), response monitor,
memory agent, register agent, handshake probe, scoreboard."""

from pyuvm import uvm_env, uvm_sequencer

from .ogv_cmd_driver import OgvCmdDriver
from .ogv_mem_agent import OgvMemAgent
from .ogv_probe import OgvProbe
from .ogv_reg_agent import OgvRegAgent
from .ogv_rsp_monitor import OgvRspMonitor
from .ogv_scoreboard import OgvScoreboard


class OgvEnv(uvm_env):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg

    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = OgvCmdDriver("driver", self, self.dut, self.cfg)
        self.rsp_mon = OgvRspMonitor("rsp_mon", self, self.dut, self.cfg)
        self.mem = OgvMemAgent("mem", self, self.dut, self.cfg)
        self.regs = OgvRegAgent("regs", self, self.dut, self.cfg)
        self.probe = OgvProbe("probe", self, self.dut)
        self.sb = OgvScoreboard("sb", self, self.cfg)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.driver.ap.connect(self.sb.cmd_export)
        self.rsp_mon.ap.connect(self.sb.rsp_export)

    async def run_phase(self):
        # coverage mode only: the FENCE cover point needs the AXI write channel
        if self.sb.cover:
            from ogv_cover_mon import watch_fence
            await watch_fence(self.dut, self.sb.cover)
