"""Lane write enables (tail beats) and read-after-write ordering: a read in the
write cycle returns the old beat, a read in the next cycle the new one."""

import cocotb

from vrf_harness import VrfHarness


@cocotb.test()
async def test_vrf_tail(dut):
    h = VrfHarness(dut)
    geo = h.geo
    nl = geo.nlanes
    full = (1 << nl) - 1
    await h.start()
    await h.reset()
    for trial in range(40):
        slot = h.rng.randrange(geo.nslot)
        bank = slot & 1
        # Wait for a cycle in which pipe 0 may use the slot's bank.
        while h.fma_bank(0) not in (None, bank):
            await h.step({})
        old = h.random_words()
        await h.step({"fma_wr": {0: (slot, 0, 1, old, full)}})
        k = h.rng.randint(1, nl)
        tail = (1 << k) - 1 if trial % 2 == 0 else h.rng.randint(1, full)
        new = h.random_words()
        # The load writer writes the tail beat while the store port reads the
        # slot in the same cycle (old data expected).
        await h.step({"ld_wr": (slot, 1, 2, new, tail), "sh_rd": {0: slot}})
        # Next cycle: the load-merge port reads the merged beat.
        await h.step({"sh_rd": {1: slot}})
        await h.drain(2)
        words, _ = h.model.read(slot)
        exp = [new[l] if (tail >> l) & 1 else old[l] for l in range(nl)]
        assert words == exp, "model does not follow the lane-enable rule"
    assert h.stats["ld_writes"] == 40
    dut._log.info("tail: %s", dict(h.stats))
