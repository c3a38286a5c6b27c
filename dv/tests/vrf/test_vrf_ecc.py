"""ECC: single-bit errors injected through inj_i on random words and bits
(data and check bits) are corrected on read and reported as CE with the
lowest erroneous lane; double-bit errors are reported as UE and the read
flagged; clean reads report nothing; an injection waits for a write that
enables its lane and is applied once."""

import cocotb

from vrf_harness import VrfHarness


async def _write(h, slot, lane_we, writer):
    """Write random data to slot, through an FMA pipe or the load writer."""
    geo = h.geo
    w = (slot, 0, 0, h.random_words(), lane_we)
    if writer == "ld":
        await h.step({"ld_wr": w})
        while h.ld_held is not None:
            await h.step({})
        return
    p = h.rng.randrange(geo.nfma)
    while h.fma_bank(p) not in (None, slot & 1):
        await h.step({})
    await h.step({"fma_wr": {p: w}})


async def _read(h, slots):
    """Read each slot once, through FMA ports (bank phase) or shared ports."""
    geo = h.geo
    for slot in slots:
        if h.rng.random() < 0.5:
            p = h.rng.randrange(geo.nfma)
            while h.fma_bank(p) not in (None, slot & 1):
                await h.step({})
            k = h.rng.randrange(geo.NREAD_FMA)
            await h.step({"fma_rd": {p * geo.NREAD_FMA + k: slot}})
        else:
            c = h.rng.randrange(geo.NSH)
            await h.step({"sh_rd": {c: slot}})
            while h.sh_held[c] is not None:
                await h.step({})
    await h.drain(3)


@cocotb.test()
async def test_vrf_ecc(dut):
    h = VrfHarness(dut)
    geo = h.geo
    nl = geo.nlanes
    full = (1 << nl) - 1
    await h.start()
    await h.reset()
    for slot in range(geo.nslot):
        await _write(h, slot, full, "ld")

    for trial in range(60):
        double = trial % 3 == 2
        lane = h.rng.randrange(nl)
        bits = h.rng.sample(range(geo.WORD_W), 2 if double else 1)
        if trial % 5 == 0:
            bits[0] = h.rng.randrange(64, geo.WORD_W)  # a check bit
        flip = sum(1 << b for b in bits)
        slot = h.rng.randrange(geo.nslot)
        ce0, ue0 = h.stats["ecc_ce_reports"], h.stats["ecc_ue_reports"]
        await h.step({"inj": (lane, flip)})
        if nl > 1 and trial % 4 == 1:
            # A write that does not enable the lane leaves the injection armed.
            other = full & ~(1 << lane)
            await _write(h, h.rng.randrange(geo.nslot), other, "ld")
            assert h.inj_armed is not None
        await _write(h, slot, full, h.rng.choice(["ld", "fma"]))
        assert h.inj_armed is None and h.model.err.get((slot, lane)) == flip
        await _read(h, [slot, slot])
        if double:
            assert h.stats["ecc_ue_reports"] == ue0 + 2, "double error not reported twice"
            assert h.stats["ecc_ce_reports"] == ce0
        else:
            assert h.stats["ecc_ce_reports"] == ce0 + 2, "single error not reported twice"
            assert h.stats["ecc_ue_reports"] == ue0
        # Rewriting the word removes the error; a clean read reports nothing.
        await _write(h, slot, full, "ld")
        await _read(h, [slot])
        assert h.stats["ecc_ce_reports"] == ce0 + (0 if double else 2)

    if nl > 1:
        # Two erroneous lanes read in one cycle: the report names the lowest.
        for trial in range(10):
            lanes = sorted(h.rng.sample(range(nl), 2))
            slots = [2 * h.rng.randrange(geo.nslot // 2) + b for b in (0, 1)]
            for lane, slot in zip(reversed(lanes), slots):
                await h.step({"inj": (lane, 1 << h.rng.randrange(64))})
                await _write(h, slot, full, "ld")
            ce0 = h.stats["ecc_ce_reports"]
            await h.step({"sh_rd": {0: slots[0], 1: slots[1]}})
            await h.drain(3)
            assert h.stats["ecc_ce_reports"] == ce0 + 1
            for slot in slots:
                await _write(h, slot, full, "ld")

    # Lane index outside the configuration: ignored (no pulse, no error).
    if nl < 8:
        await h.step({"inj": (nl, 1)})
        await _write(h, 0, full, "ld")
        assert h.inj_armed is None
    await h.run(300)
    await h.drain()
    s = h.stats
    dut._log.info("ecc: %s", dict(s))
    assert s["inj_applied"] >= 60 and s["ce_reads"] >= 80 and s["ue_reads"] >= 40
