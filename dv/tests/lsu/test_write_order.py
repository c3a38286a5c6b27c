"""Load-store unit: write order across AWIDs (LSU chapter, Stores, Write IDs
and Write order across IDs). Each store's bursts carry its store-table entry
as AWID; a store overlapping an older one waits for the older one's last B
before its first AW, and a store disjoint from the older ones does not."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from lsu_env import FUNCT_STRIDED, Geometry, Instr
from lsu_tb import CONFIG, SEED, check_state, run_program, setup, TEST_TIMEOUT_US


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_write_order(dut):
    """Pairs of stores under a memory that holds every B 60 to 68 cycles:
    an overlapping pair (two unit-stride stores sharing bytes; a strided
    store after a unit-stride one; a unit-stride store after a strided one)
    has the second store's first AW after the first store's last B; a
    disjoint pair has it before (both in flight, different AWIDs). Memory and
    registers are checked against the model."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2300)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, b_latency=60)
    ev = []  # (cycle, "aw" or "b", id)

    async def watch():
        cyc = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cyc += 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                ev.append((cyc, "aw", int(dut.m_axi_awid.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                ev.append((cyc, "b", int(dut.m_axi_bid.value)))
    cocotb.start_soon(watch())
    vl = geo.vlen // 32  # one register of FP32 elements
    nb = vl * 4
    base = 0x2000
    # a strided store counts as covering all of memory
    pairs = [
        ("waits", Instr("st", 16, 32, 1, vl, base + 4),
         Instr("st", 17, 32, 1, vl, base + nb - 8)),
        ("waits", Instr("st", 18, 32, 1, vl, base + 0x400),
         Instr("st", 19, 32, 1, 4, base + 0x2000, funct=FUNCT_STRIDED, stride=0x40)),
        ("waits", Instr("st", 20, 32, 1, 4, base + 0x800, funct=FUNCT_STRIDED, stride=0x100),
         Instr("st", 21, 32, 1, vl, base + 0xC00 + 4)),
        ("disjoint", Instr("st", 22, 32, 1, vl, base + 0x1000 + 4),
         Instr("st", 23, 32, 1, vl, base + 0x1000 + 4 + nb)),
    ]
    ids = set()
    for kind, s1, s2 in pairs:
        first = len(ev)
        await run_program(env, model, [s1, s2])
        seq = ev[first:]
        aw = [(c, i) for c, k, i in seq if k == "aw"]
        b = [(c, i) for c, k, i in seq if k == "b"]
        id1, id2 = aw[0][1], aw[-1][1]
        ids.update((id1, id2))
        assert id1 != id2, f"{kind}: both stores used AWID {id1}"
        last_b1 = max(c for c, i in b if i == id1)
        first_aw2 = min(c for c, i in aw if i == id2)
        dut._log.info(f"{kind}: first store ID {id1} last B at {last_b1}, second store ID "
                      f"{id2} first AW at {first_aw2}")
        if kind == "waits":
            assert first_aw2 > last_b1, f"{kind}: second store's AW before the first's last B"
        else:
            assert first_aw2 < last_b1, f"{kind}: disjoint stores not in flight together"
    dut._log.info(f"AWIDs used: {sorted(ids)}")
    await check_state(env, model, sub)
