"""Random writes and reads through every port against the register model,
with shared-port and write-port contention and tail lane enables; then the
same traffic with random single- and double-bit injections."""

import cocotb

from vrf_harness import VrfHarness


@cocotb.test()
async def test_vrf_random(dut):
    h = VrfHarness(dut)
    await h.start()
    await h.reset()
    await h.run(1500)
    await h.run(1500, p_rd=1.0, p_wr=0.9, p_sh=0.9, p_ld=0.9)
    await h.drain()
    s = h.stats
    dut._log.info("random: %s", dict(s))
    assert s["reads"] > 3000 and s["fma_writes"] > 1000 and s["ld_writes"] > 300
    assert s["sh_contention"] > 50, "no shared-port contention exercised"
    assert s["ld_refused"] > 50, "no load write refused by an FMA write"
    assert s["ecc_ce_reports"] == 0 and s["ecc_ue_reports"] == 0
    # Injected errors in random traffic (both banks writing one lane included).
    await h.run(1500, p_rd=1.0, p_wr=0.9, p_sh=0.9, p_ld=0.9, p_inj=0.1)
    await h.drain()
    dut._log.info("random with injection: %s", dict(s))
    assert s["inj_applied"] > 50 and s["ecc_ce_reports"] > 20 and s["ecc_ue_reports"] > 20
