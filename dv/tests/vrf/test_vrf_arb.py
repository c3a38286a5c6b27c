"""Shared read-port arbitration and write-port priority under contention:
round-robin between the shared clients of one bank (every request granted
within NSH cycles, grants shared evenly), both banks granted in parallel, and
a load write held off by FMA writes to its bank, granted once the bank is free."""

import cocotb

from vrf_harness import VrfHarness


@cocotb.test()
async def test_vrf_arb(dut):
    h = VrfHarness(dut)
    geo = h.geo
    await h.start()
    await h.reset()

    # Every shared client on bank 0, re-requesting as soon as granted.
    for _ in range(200):
        plan = {"sh_rd": {}}
        for c in range(geo.NSH):
            if h.sh_held[c] is None:
                plan["sh_rd"][c] = 2 * h.rng.randrange(geo.nslot // 2)
        await h.step(plan)
    while any(s is not None for s in h.sh_held):
        await h.step({})
    grants = [h.stats[f"sh_gnt{c}"] for c in range(geo.NSH)]
    assert sum(grants) == 200 + geo.NSH - 1, f"shared port idle under contention {grants}"
    assert min(grants) >= 200 // geo.NSH - 1, f"uneven shared-port grants {grants}"
    assert h.stats["sh_wait_max"] == geo.NSH - 1

    # Clients on different banks are granted in the same cycle.
    for i in range(20):
        await h.step({"sh_rd": {0: 2 * i, 1: 2 * i + 1}})
        assert h.sh_held == [None] * geo.NSH, "clients on different banks not both granted"
    await h.drain()

    # Load write against FMA writes to its bank.
    full = (1 << geo.nlanes) - 1
    for trial in range(10):
        slot = 2 * h.rng.randrange(geo.nslot // 2) + (trial & 1)
        bank = slot & 1
        busy = 3 + trial
        plan = {"ld_wr": (slot, 1, 7, h.random_words(), full)}
        for _ in range(busy):
            plan.setdefault("fma_wr", {})
            for p in range(geo.nfma):
                b = h.fma_bank(p)
                if b is None or b == bank:
                    plan["fma_wr"][p] = h.random_write(h.random_slot(bank))
            await h.step(plan)
            plan = {}
            assert h.ld_held is not None, "load granted while its bank was written by FMA"
        await h.step({})
        assert h.ld_held is None, "load not granted on a free bank"
    await h.drain()
    dut._log.info("arb: %s", dict(h.stats))
