"""VRF clear after reset: every slot reads zero with no error, from random
initial RAM contents; the clear lasts NSLOT/2 cycles, grants no writer and
emits no write event (the harness checks both every cycle)."""

import cocotb

from vrf_harness import VrfHarness


@cocotb.test()
async def test_vrf_clear(dut):
    h = VrfHarness(dut)
    geo = h.geo
    await h.start()
    # A load write waiting from the first cycle of the clear is held off.
    pending = (5, 1, 3, h.random_words(), (1 << geo.nlanes) - 1)
    busy = await h.reset(ld_during_clear=pending)
    assert busy == geo.nslot // 2, f"clear took {busy} cycles, expected {geo.nslot // 2}"
    assert h.stats["ld_writes"] == 1, "held load write not granted right after the clear"
    assert h.stats["ld_wait_max"] == busy - 1, f"load waited {h.stats['ld_wait_max']}"

    # Second reset: this time without traffic; read every slot through every port.
    busy = await h.reset()
    assert busy == geo.nslot // 2
    todo = {0: [s for s in range(geo.nslot) if s % 2 == 0],
            1: [s for s in range(geo.nslot) if s % 2 == 1]}
    fma_left = {p: {0: list(todo[0]), 1: list(todo[1])} for p in range(geo.nfma)}
    sh_left = [list(range(geo.nslot)) for _ in range(geo.NSH)]
    while any(fma_left[p][b] for p in fma_left for b in (0, 1)) or any(sh_left):
        plan = {"fma_rd": {}, "sh_rd": {}}
        for p in range(geo.nfma):
            bank = h.fma_bank(p)
            banks = [bank] if bank is not None else [0, 1]
            for b in banks:
                if fma_left[p][b]:
                    for k in range(geo.NREAD_FMA):
                        if fma_left[p][b]:
                            plan["fma_rd"][p * geo.NREAD_FMA + k] = fma_left[p][b].pop()
                    break
        for c in range(geo.NSH):
            if h.sh_held[c] is None and sh_left[c]:
                plan["sh_rd"][c] = sh_left[c].pop()
        await h.step(plan)
    await h.drain()
    assert h.stats["reads"] >= geo.nslot * (1 + geo.NSH)
    assert h.stats["ecc_ce_reports"] == 0 and h.stats["ecc_ue_reports"] == 0
    dut._log.info("clear: %s", dict(h.stats))
