"""Testbench memory of the load-store unit tests that use a RAM: the
top-level environment's AXI4 read and write sides (dv/env) on one memory
image, in their default reorder mode (read bursts of different IDs out of
order, R beats of different IDs interleaved, B of different IDs out of
order) with a short random read latency. read_if and write_if are the two
sides (their channels take the tests' pause generators); read() reads the
image."""

import logging

from cocotbext.axi import AxiBus

from env.ogv_axi_ram_read import OgvAxiRamRead
from env.ogv_axi_ram_write import OgvAxiRamWrite


class LsuRam:
    def __init__(self, dut, mem, rng, latency=2, jitter=8):
        self.mem = mem
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.read_if = OgvAxiRamRead(bus.read, dut.clk, dut.rst_ni, len(mem), mem, rng,
                                     latency, jitter)
        self.write_if = OgvAxiRamWrite(bus.write, dut.clk, dut.rst_ni, len(mem), mem, rng)
        self.read_if.log.setLevel(logging.WARNING)
        self.write_if.log.setLevel(logging.WARNING)

    def read(self, addr, n):
        return bytes(self.mem[addr:addr + n])

    @property
    def protocol_errors(self):
        return self.read_if.protocol_errors + self.write_if.protocol_errors
