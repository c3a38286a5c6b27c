"""Load-store unit: the write channels' handshake dependencies (AMBA AXI
protocol specification, Dependencies between channel handshake signals: the
manager waits for neither AWREADY nor WREADY before it asserts AWVALID or
WVALID). Three subordinates, each with random AWREADY gaps: one that waits
for W before it takes an AW (AWREADY only while WVALID is high, or once the
burst's W beats were all taken); one with WREADY only while an accepted AW
has W beats to come; both. Against each, unit-stride stores of 1 to 8 bus beats (block-aligned
and unaligned bases), strided, indexed and segmented stores, one at a time
and then back to back with loads of other memory between them: every access
completes OK, and memory and the register file match the model. With
AWREADY gated by WVALID and WREADY always high, W beats (WLAST included) are
accepted before their AW is."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from gather_util import write_index
from lsu_env import FUNCT_INDEXED, FUNCT_STRIDED, Geometry, Instr
from lsu_tb import CONFIG, SEED, TEST_TIMEOUT_US, check_state, run_program, setup
from seg_util import SegInstr

MODES = (("awready with wvalid", True, False), ("wready after aw", False, True),
         ("both", True, True))


def stores(geo, base, vs2):
    """Stores of every kind into [base, base + 0x2000): unit stride of n = 1
    to 8 bus beats at 8-beat-aligned bases (one burst each) and at unaligned
    bases, a strided, an indexed and a segmented store."""
    out = []
    reg_bytes = geo.vlen // 8
    for n in range(1, 9):
        lmul = next(m for m in (1, 2, 4, 8) if n * geo.bb <= m * reg_bytes)
        vl = n * geo.bb // 4
        out.append(Instr("st", 16, 32, lmul, vl, base + 0x100 * (n - 1)))
        out.append(Instr("st", 16, 32, lmul, vl, base + 0x900 + 0x100 * (n - 1) + 4 * n))
    vl = geo.vlen // 32
    out.append(Instr("st", 24, 32, 1, vl, base + 0x1200, funct=FUNCT_STRIDED, stride=12))
    idx = [0x10 * ((5 * i) % vl) for i in range(vl)]
    out.append(Instr("st", 24, 32, 1, vl, base + 0x1600, funct=FUNCT_INDEXED, vs2=vs2, idx=idx))
    out.append(SegInstr("st", 16, 32, 1, vl, base + 0x1800 + 4, 3).set_span(geo))
    return out


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_aw_wait_w(dut):
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 2800)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    gaps = {"on": False}
    seen = {"w_first": 0, "aw": 0, "wlast": 0}

    async def awready_gaps():
        # the subordinate's own AWREADY, randomly low (the harness gates it
        # with WVALID in the modes that wait for W)
        while True:
            await RisingEdge(dut.clk)
            dut.m_axi_awready.value = int(not gaps["on"] or rng.random() < 0.5)

    async def watch():
        # WLAST handshakes of bursts whose AW has not been accepted yet
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value) and int(dut.awready_to_lsu.value):
                seen["aw"] += 1
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and \
                    int(dut.m_axi_wlast.value):
                seen["wlast"] += 1
                if seen["wlast"] > seen["aw"]:
                    seen["w_first"] += 1

    cocotb.start_soon(awready_gaps())
    cocotb.start_soon(watch())
    for k, (name, aw_wait_w, w_after_aw) in enumerate(MODES):
        dut._log.info("subordinate: %s", name)
        dut.aw_wait_w.value = int(aw_wait_w)
        sub.w_after_aw = w_after_aw
        gaps["on"] = True
        before = seen["w_first"]
        base = 0x2000 + 0x4000 * k
        vs2 = 8
        one = stores(geo, base, vs2)
        await write_index(env, model, one[-2])
        # one at a time
        for ins in one:
            await run_program(env, model, [ins])
        # back to back, with loads of other memory into v0..v7 between them
        prog = []
        for i, ins in enumerate(stores(geo, base + 0x2000, vs2)):
            prog.append(ins)
            if i % 4 == 3:
                prog.append(Instr("ld", 4 * (i % 8 // 4), 32, 4, geo.vlen // 8,
                                  0xE000 + 0x100 * (i % 16)))
        await write_index(env, model, [x for x in prog if x.funct == FUNCT_INDEXED][0])
        await run_program(env, model, prog)
        if aw_wait_w and not w_after_aw:
            assert seen["w_first"] > before, f"{name}: no WLAST was accepted before its AW"
        gaps["on"] = False
        dut.aw_wait_w.value = 0
        sub.w_after_aw = False
        await RisingEdge(dut.clk)
        dut.m_axi_wready.value = 1
    dut._log.info("WLAST accepted before the AW of its burst: %d times", seen["w_first"])
    await check_state(env, model, sub)
