"""Load-store unit: the same stream with arrays at bases that are not bus-beat aligned."""

import cocotb

from lsu_tb import throughput_case, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_throughput_unaligned(dut):
    """The same stream with arrays at bases that are not bus-beat aligned."""
    await throughput_case(dut, "unaligned", 0x1000 + 20, 0x9000 + 12)
