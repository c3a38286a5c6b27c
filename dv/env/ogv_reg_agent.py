"""Register agent: AxiLiteMaster on s_axil in the pclk domain."""

import logging

from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_component


class OgvRegAgent(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg

    def build_phase(self):
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"),
                                    self.dut.pclk, self.dut.prst_ni,
                                    reset_active_level=False)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    async def read32(self, addr):
        r = await self.master.read(addr, 4)
        return int.from_bytes(r.data, "little"), int(r.resp)

    async def write32(self, addr, value):
        r = await self.master.write(addr, int(value).to_bytes(4, "little"))
        return int(r.resp)
