"""Load-store unit: R-beat busy fraction of the FP32 axpy memory stream with a
100-cycle read latency, aligned arrays (the specification's figure: 0.85)."""

import cocotb

from lsu_tb import throughput_case, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_throughput(dut):
    """FP32 axpy memory stream, LMUL 8, 100-cycle read latency, aligned arrays:
    R-beat busy fraction = R beats / cycles from the first AR handshake to the
    last R beat (the test plan's definition), 4,096 elements (1,024 in the
    safety-monitor configuration)."""
    await throughput_case(dut, "aligned", 0x1000, 0x9000)
