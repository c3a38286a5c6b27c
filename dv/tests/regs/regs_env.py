"""Bench setup shared by the register-block tests (ogv_regs_tb).

pclk runs at 100 MHz and clk at 400 MHz with unrelated phases; the AXI4-Lite
master of cocotbext-axi drives s_axil on pclk. Every test runs under a cycle
watchdog (WATCHDOG_PCLK cycles of pclk): a hang fails the test.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

import cycle_watchdog
import regs_map as R

PCLK_NS = 10.0
CLK_NS = 2.5
# Cycle limit of one test: the longest test takes about 2,300 pclk cycles.
WATCHDOG_PCLK = 20_000


def info_bits(src=0, pipe=0, lane=0, block=0, sub=0):
    """ogv_pkg::fault_info_t packed: {src[2:0], pipe[1:0], lane[2:0], block[3:0], sub}."""
    return (src << 10) | (pipe << 8) | (lane << 5) | (block << 1) | sub


class RegsEnv:
    def __init__(self, dut):
        self.dut = dut
        self.config = int(dut.CONFIG.value)
        self.cfg = R.CONFIGS[self.config]
        self.nres = int(dut.NRES.value)
        self.axil = None

    async def start(self):
        dut = self.dut
        for name in ("st_idle_i", "st_trapped_i", "st_wdog_i", "st_axi_tmo_i",
                     "st_ecc_ce_i", "st_ecc_ue_i", "st_perf_cycles_i", "st_perf_cmds_i",
                     "st_perf_fma_i", "st_perf_rbeats_i", "st_perf_stall_i", "done_evt_i",
                     "res_valid_i", "res_info_i", "ecc_ce_valid_i", "ecc_ue_valid_i",
                     "wdog_valid_i", "axi_tmo_valid_i", "lane_cmp_valid_i", "other_info_i",
                     "lc_take_i", "lc_diag_i", "lc_end_i", "lc_res_i", "lc_flush_i"):
            getattr(dut, name).value = 0
        dut.st_idle_i.value = 1
        dut.prst_ni.value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        await Timer(3.7, unit="ns")
        cocotb.start_soon(Clock(dut.pclk, PCLK_NS, unit="ns").start())
        cycle_watchdog.start(dut.pclk, WATCHDOG_PCLK, "regs")
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.pclk,
                                  dut.prst_no, reset_active_level=False)
        await ClockCycles(dut.pclk, 4)
        dut.prst_ni.value = 1
        dut.rst_ni.value = 1
        await ClockCycles(dut.pclk, 4)

    async def reset_both(self, cycles=4):
        """Both resets low together for cycles pclk cycles, as at the start;
        returns 4 pclk cycles after the release."""
        dut = self.dut
        await FallingEdge(dut.pclk)
        dut.prst_ni.value = 0
        dut.rst_ni.value = 0
        await ClockCycles(dut.pclk, cycles)
        dut.prst_ni.value = 1
        dut.rst_ni.value = 1
        await ClockCycles(dut.pclk, 4)

    async def reset_core(self, cycles=4):
        """rst_ni alone low for cycles clk cycles (prst_ni stays high); returns
        at the release, with the core domain's synchronized reset still low."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk, cycles, rising=False)
        dut.rst_ni.value = 1

    async def reset_reg_domain(self, cycles=5):
        """prst_ni alone low for cycles pclk cycles (rst_ni stays high); returns
        at the first pclk edge after the release that sees the register
        domain's synchronized reset (and with it the AXI4-Lite master's) high."""
        dut = self.dut
        await FallingEdge(dut.pclk)
        dut.prst_ni.value = 0
        await ClockCycles(dut.pclk, cycles, rising=False)
        dut.prst_ni.value = 1
        while True:
            await RisingEdge(dut.pclk)
            if str(dut.prst_no.value) == "1":
                return

    async def read(self, addr):
        r = await self.axil.read(addr, 4)
        assert r.resp == AxiResp.OKAY, f"read {addr:#x}: response {r.resp}"
        return int.from_bytes(r.data, "little")

    async def write(self, addr, value, nbytes=4, offset=0):
        data = (value >> (8 * offset)).to_bytes(4, "little")[:nbytes]
        r = await self.axil.write(addr + offset, data)
        assert r.resp == AxiResp.OKAY, f"write {addr:#x}: response {r.resp}"

    async def clk_fall(self, n=1):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def pulse(self, sig, value=1):
        """Drive sig for exactly one clk cycle (set after a falling edge)."""
        await FallingEdge(self.dut.clk)
        sig.value = value
        await FallingEdge(self.dut.clk)
        sig.value = 0

    async def cycles_until(self, cond, limit):
        """clk rising edges until cond() holds (checked after each edge)."""
        for n in range(1, limit + 1):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if cond():
                return n
        return None
