"""Register block reachable through AXI4-Lite on pclk: REG_ID and REG_VERSION
read back the identification values of the specification with OKAY."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C


@pyuvm.test()
class TestRegsId(OgvBaseTest):
    dump_vrf = False

    async def body(self):
        regs = self.env.regs
        ident, resp = await regs.read32(C.REG_ID)
        self.check(resp == 0 and ident == C.OGV_ID,
                   f"REG_ID read 0x{ident:08x} resp {resp}, expected 0x{C.OGV_ID:08x} OKAY")
        ver, resp = await regs.read32(C.REG_VERSION)
        self.check(resp == 0 and ver == C.OGV_VERSION,
                   f"REG_VERSION read 0x{ver:08x} resp {resp}, expected "
                   f"0x{C.OGV_VERSION:08x} OKAY")
