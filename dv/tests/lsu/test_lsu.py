"""Unit tests of the load-store unit (ogv_lsu through ogv_lsu_harness).

Expected memory and register contents come from the byte-level model in
lsu_env.py, written from the programming model; expected fault elements
are computed in Python from the access geometry.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from lat_sub import LatSub
from lsu_env import (CAUSE_AXI_TIMEOUT, CAUSE_ECC_UE, CAUSE_ILLEGAL, CAUSE_LOAD_DECERR,
                     CAUSE_LOAD_SLVERR, CAUSE_MISALIGNED, CAUSE_STORE_DECERR, CAUSE_STORE_SLVERR,
                     FUNCT_INDEXED, FUNCT_STRIDED, Geometry, Instr, LsuEnv, Model, random_access,
                     random_strided)

CONFIG = int(os.environ.get("LSU_CONFIG", "0"))
SEED = int(os.environ.get("LSU_SEED", "1"))
MEM_SIZE = 1 << 16


async def setup(dut, geo, rng, use_ram=True, **sub_args):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    env = LsuEnv(dut, geo, dut._log)
    env.init_signals()
    mem = bytearray(rng.randbytes(MEM_SIZE))
    if use_ram:
        ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_ni,
                     reset_active_level=False, size=MEM_SIZE)
        ram.write(0, bytes(mem))
        sub = ram
    else:
        sub = LatSub(dut, mem, geo.bb, **sub_args)
        sub.init()
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_ni.value = 1
    vrf = bytearray(rng.randbytes(geo.nslot * geo.bb))
    for s in range(geo.nslot):
        await env.vrf_write(s, vrf[s * geo.bb:(s + 1) * geo.bb])
    model = Model(geo, mem, vrf)
    cocotb.start_soon(env.committer())
    cocotb.start_soon(env.monitor())
    if not use_ram:
        cocotb.start_soon(sub.run())
    return env, model, sub


def mem_image(sub):
    if isinstance(sub, AxiRam):
        return bytes(sub.read(0, MEM_SIZE))
    return bytes(sub.mem)


async def run_program(env, model, prog):
    for ins in prog:
        await env.issue(ins)
    ok = await env.wait_all()
    assert ok, "program did not complete"
    for ins in prog:
        assert ins.cpl is not None and ins.cpl[:2] == (0, 0), f"{ins}: completion {ins.cpl}"
        if ins.kind == "ld":
            model.load(ins)
        else:
            model.store(ins)


async def check_state(env, model, sub):
    assert not env.errors, env.errors[:5]
    got_mem = mem_image(sub)
    if got_mem != bytes(model.mem):
        bad = [i for i in range(MEM_SIZE) if got_mem[i] != model.mem[i]]
        raise AssertionError(f"memory differs at {len(bad)} bytes, first {bad[0]:#x}")
    got_vrf = await env.vrf_read_all()
    if got_vrf != bytes(model.vrf):
        bad = [i for i in range(len(got_vrf)) if got_vrf[i] != model.vrf[i]]
        raise AssertionError(f"VRF differs at {len(bad)} bytes, first slot "
                             f"{bad[0] // env.geo.bb} byte {bad[0] % env.geo.bb}")


def backpressure(rng, p):
    while True:
        yield rng.random() < p


@cocotb.test()
async def test_directed(dut):
    """Aligned, unaligned, one-beat and partial-lane loads and stores."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED)
    env, model, sub = await setup(dut, geo, rng)
    bb = geo.bb
    prog = []
    cases = [
        (32, 1, geo.vlen // 32, 0x100),           # one register, aligned
        (32, 1, geo.vlen // 32, 0x203),           # unaligned
        (16, 1, 3, 0x305),                        # inside one bus beat, partial lane
        (16, 1, 1, 0x300 + bb - 2),               # last bytes of a bus beat
        (64, 8, 8 * geo.vlen // 64, 0x1000 - 40),  # group of 8 across 4 KB
        (32, 2, 5, 0x777),                        # partial lane at the tail
        (16, 4, 4 * geo.vlen // 16, 0x2001),      # LMUL 4, one-byte offset
        (64, 1, 1, 0x3000 + bb - 8),
    ]
    for i, (sew, lmul, vl, addr) in enumerate(cases):
        prog.append(Instr("ld", (8 * (i % 2)), sew, lmul, vl, addr))
        prog.append(Instr("st", 16 + 8 * (i % 2), sew, lmul, vl, addr + 0x4000 + 3 * i))
    await run_program(env, model, prog)
    await check_state(env, model, sub)


@cocotb.test()
async def test_random(dut):
    """Random unit-stride mix under AXI and VRF-port back-pressure."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 100)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.aw_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.ar_channel.set_pause_generator(backpressure(rng, 0.3))

    async def grant_noise():
        while True:
            await RisingEdge(dut.clk)
            dut.rd_gnt_en.value = int(rng.random() < 0.7)
            dut.wr_gnt_en.value = int(rng.random() < 0.7)
    cocotb.start_soon(grant_noise())
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120"))):
        kind = rng.choice(["ld", "st"])
        # loads write v0..v15, stores read v16..v31: no register hazards,
        # memory hazards in both directions
        prog.append(random_access(rng, geo, kind, 0x3000, 0 if kind == "ld" else 16))
    await run_program(env, model, prog)
    await check_state(env, model, sub)


@cocotb.test()
async def test_load_errors(dut):
    """SLVERR/DECERR on a read beat: lowest element with a byte in that beat."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 200)
    bb = geo.bb
    base = 0x800 + 5
    # third bus beat of the access answers SLVERR, a later one DECERR
    err_beat = (base // bb + 2) * bb
    rd_err = {err_beat: 2, err_beat + 3 * bb: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=20, rd_err=rd_err)
    sew = 32
    vl = 8 * geo.vlen // sew
    ld = Instr("ld", 0, sew, 8, vl, base)
    await env.issue(ld)
    ld2 = Instr("ld", 8, 16, 1, geo.vlen // 16, 0x2000)
    await env.issue(ld2)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if ld.cpl is not None and ld2.cpl is not None:
            break
    assert ld.cpl is not None, "faulting load did not complete"
    exp_elem = (err_beat - base) // (sew // 8)
    assert ld.cpl[0] == 1 and ld.cpl[2] == CAUSE_LOAD_SLVERR, ld.cpl
    assert ld.cpl[3] == exp_elem, f"elem {ld.cpl[3]} expected {exp_elem}"
    assert ld2.cpl == (0, 0, 0, 0), ld2.cpl
    # a DECERR in the first beat of another load reports element 0
    env.flush_req = True
    await ClockCycles(dut.clk, 40)
    sub.rd_err[0x3000] = 3
    ld3 = Instr("ld", 0, 64, 1, geo.vlen // 64, 0x3000 + 3)
    await env.issue(ld3)
    for _ in range(500):
        await RisingEdge(dut.clk)
        if ld3.cpl is not None:
            break
    assert ld3.cpl == (1, 0, CAUSE_LOAD_DECERR, 0), ld3.cpl
    assert not env.errors, env.errors[:5]


@cocotb.test()
async def test_store_bus_error(dut):
    """B error on a committed store: one BUS_ERROR report with host tag and seq."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 300)
    bb = geo.bb
    wr_err = {0x1000 + bb: 2, 0x1000 + 9 * bb: 2, 0x5000: 3}
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, wr_err=wr_err)
    st1 = Instr("st", 16, 64, 8, 8 * geo.vlen // 64, 0x1000)  # two erroring bursts
    st2 = Instr("st", 24, 32, 1, 4, 0x5000 + 4)
    st3 = Instr("st", 24, 32, 1, 4, 0x6000)
    for s in (st1, st2, st3):
        await env.issue(s)
    assert await env.wait_all(), "stores did not finish"
    await ClockCycles(dut.clk, 10)
    exp = [(0x1000 + st1.seq, st1.seq, CAUSE_STORE_SLVERR),
           (0x1000 + st2.seq, st2.seq, CAUSE_STORE_DECERR)]
    assert env.berrs == exp, f"bus errors {env.berrs} expected {exp}"
    assert not env.errors, env.errors[:5]


@cocotb.test()
async def test_timeout(dut):
    """A read never answered: one timeout report and an MCHECK completion."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 400)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10, hang={0x2000})
    dut.axi_timeout.value = 200
    ld = Instr("ld", 0, 32, 1, geo.vlen // 32, 0x2000)
    ld_ok = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x4000)
    await env.issue(ld)
    await env.issue(ld_ok)
    for _ in range(600):
        await RisingEdge(dut.clk)
    assert ld.cpl is not None and ld.cpl[1] == 1 and ld.cpl[2] == CAUSE_AXI_TIMEOUT, ld.cpl
    # loads are written in program order: the younger load waits for the flush
    # that the machine check causes
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    env.flush_req = True
    await ClockCycles(dut.clk, 5)
    ld_new = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x4000)
    await run_program(env, model, [ld_new])
    await ClockCycles(dut.clk, 300)
    assert env.tmo_reports == 1, f"{env.tmo_reports} timeout reports"
    await check_state(env, model, sub)


@cocotb.test()
async def test_unsupported_and_empty(dut):
    """Indexed accesses complete illegal (not built); VL = 0 completes at once."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 500)
    env, model, sub = await setup(dut, geo, rng)
    a = Instr("ld", 0, 32, 1, 0, 0x100)
    b = Instr("st", 16, 32, 1, 0, 0x100)
    await env.issue(a)
    await env.issue(b)
    assert await env.wait_all()
    assert a.cpl == (0, 0, 0, 0) and b.cpl == (0, 0, 0, 0), (a.cpl, b.cpl)
    c = Instr("ld", 0, 32, 1, 4, 0x100, funct=FUNCT_INDEXED)
    await env.issue(c)
    for _ in range(50):
        await RisingEdge(dut.clk)
    assert c.cpl == (1, 0, CAUSE_ILLEGAL, 0), c.cpl
    assert env.ar_log == [] and env.aw_log == []
    await check_state(env, model, sub)


@cocotb.test()
async def test_flush_and_reset(dut):
    """Flush drops uncommitted stores, drains reads; reset under traffic leaves it idle."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 600)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=30)
    env.commit_enable = False
    st = Instr("st", 16, 32, 8, 8 * geo.vlen // 32, 0x1000)
    ld = Instr("ld", 0, 32, 8, 8 * geo.vlen // 32, 0x2003)
    await env.issue(st)
    await env.issue(ld)
    await ClockCycles(dut.clk, 20)
    env.flush_req = True
    await ClockCycles(dut.clk, 200)
    assert env.aw_log == [], "a flushed store reached AXI"
    await ReadOnly()
    assert int(dut.lsu_wr_idle.value) == 1
    await RisingEdge(dut.clk)
    # the unit works after the flush
    env.commit_enable = True
    ld2 = Instr("ld", 8, 32, 1, geo.vlen // 32, 0x2003)
    st2 = Instr("st", 24, 16, 1, 7, 0x3001)
    await run_program(env, model, [ld2, st2])
    await check_state(env, model, sub)
    # reset in the middle of traffic
    prog = [random_access(rng, geo, k, 0x3000, 0 if k == "ld" else 16)
            for k in ["ld", "st"] * 4]
    for ins in prog:
        await env.issue(ins)
    await ClockCycles(dut.clk, 15)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk, 150)
    await ReadOnly()
    for sig in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "ld_cpl_valid",
                "st_cpl_valid", "berr_valid"):
        assert int(getattr(dut, sig).value) == 0, f"{sig} active after reset"
    assert int(dut.lsu_wr_idle.value) == 1


@cocotb.test()
async def test_throughput(dut):
    """FP32 axpy stream, LMUL 8, 100-cycle read latency: R-beat occupancy."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 700)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=100)
    vl = 8 * geo.vlen // 32
    nbytes = vl * 4
    iters = 16
    prog = []
    for i in range(iters):
        x = 0x1000 + i * nbytes
        y = 0x6000 + i * nbytes
        prog.append(Instr("ld", 0, 32, 8, vl, x))
        prog.append(Instr("ld", 8, 32, 8, vl, y))
        prog.append(Instr("st", 16, 32, 8, vl, y))
    first = None
    last = None

    async def watch():
        nonlocal first, last
        cyc = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cyc += 1
            if int(dut.m_axi_rvalid.value):
                if first is None:
                    first = cyc
                last = cyc
    cocotb.start_soon(watch())
    await run_program(env, model, prog)
    beats = sum(n for _, n, _ in env.ar_log)
    busy = beats / (last - first + 1)
    dut._log.info(f"R beats {beats} over {last - first + 1} cycles: occupancy {busy:.3f}")
    await check_state(env, model, sub)
    if CONFIG == 0:
        # the target is set at the edge-inference configuration only
        assert busy >= 0.85, f"R-beat occupancy {busy:.3f} below the specification's 0.85"


@cocotb.test()
async def test_scoreboard(dut):
    """Loads write a beat only when its old generation is written and idle,
    with the next generation; stores read a beat only when written, with one
    read event per beat."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 800)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    bpr = geo.bpr
    ld = Instr("ld", 4, 32, 2, 2 * geo.vlen // 32, 0x1000)
    ld.par = 0b0110  # generation before the load, per beat
    st = Instr("st", 20, 32, 2, 2 * geo.vlen // 32, 0x2000)
    st.par = 0b1001
    # hold beat 1 of the load (generation 1) and beat 3 of the store (generation 1)
    dut.sb_hold.value = 1
    dut.sb_hold_slot.value = 4 * bpr + 1
    dut.sb_hold_gen.value = 1
    await env.issue(ld)
    await ClockCycles(dut.clk, 60)
    slots = [s for _, s, _ in env.ld_wrs]
    assert 4 * bpr + 1 not in slots, "load wrote a held beat"
    assert slots == [4 * bpr], f"load writes {slots}: beats after the held one must wait"
    await RisingEdge(dut.clk)
    dut.sb_hold_slot.value = 20 * bpr + 3
    await ClockCycles(dut.clk, 20)
    assert ld.cpl == (0, 0, 0, 0), ld.cpl
    exp = [(4 * bpr + j, 1 - ((ld.par >> j) & 1)) for j in range(4)]
    got = [(s, p) for _, s, p in env.ld_wrs]
    assert got == exp, f"load writes {got} expected {exp}"
    await env.issue(st)
    await ClockCycles(dut.clk, 40)
    assert len(env.st_evts) == 3, f"{len(env.st_evts)} store reads while beat 3 held"
    assert st.cpl is None, "store completed with a beat unread"
    await RisingEdge(dut.clk)
    dut.sb_hold.value = 0
    assert await env.wait_all()
    assert len(env.st_evts) == 4
    model.load(ld)
    model.store(st)
    await check_state(env, model, sub)


@cocotb.test()
async def test_store_ecc_ue(dut):
    """An uncorrectable store-data word: MCHECK ECC_UE, never reaches AXI."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 900)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    dut.ue_en.value = 1
    dut.ue_slot.value = 16 * geo.bpr + 1
    st = Instr("st", 16, 32, 1, geo.vlen // 32, 0x1000)
    await env.issue(st)
    for _ in range(100):
        await RisingEdge(dut.clk)
        if st.cpl is not None:
            break
    assert st.cpl is not None and st.cpl[1] == 1 and st.cpl[2] == CAUSE_ECC_UE, st.cpl
    env.flush_req = True
    await ClockCycles(dut.clk, 50)
    assert env.aw_log == [], "a store with an uncorrectable data word reached AXI"
    dut.ue_en.value = 0
    st2 = Instr("st", 16, 32, 1, geo.vlen // 32, 0x1000)
    await run_program(env, model, [st2])
    await check_state(env, model, sub)


@cocotb.test()
async def test_random_flush(dut):
    """Random traffic with flushes: exactly the committed stores reach memory."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1000)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.3))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.3))
    done = False

    async def flusher():
        while not done:
            await ClockCycles(dut.clk, rng.randint(20, 200))
            env.flush_req = True
    cocotb.start_soon(flusher())
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120"))):
        kind = rng.choice(["ld", "st"])
        ins = random_access(rng, geo, kind, 0x3000, 0 if kind == "ld" else 16)
        prog.append(ins)
        await env.issue(ins)
    done = True
    await ClockCycles(dut.clk, 2)
    assert await env.wait_all(), "program did not complete"
    committed = []
    for ins in env.prog:
        if ins.cpl is not None and getattr(ins, "committed", False):
            committed.append(ins)
    assert not env.errors, env.errors[:5]
    for ins in committed:
        if ins.kind == "st":
            model.store(ins)
    got = mem_image(sub)
    if got != bytes(model.mem):
        bad = [i for i in range(MEM_SIZE) if got[i] != model.mem[i]]
        raise AssertionError(f"memory differs at {len(bad)} bytes, first {bad[0]:#x}")
    dut._log.info(f"{len(committed)} of {len(env.prog)} instructions committed")
    assert 0 < len(committed) < len(env.prog)


@cocotb.test()
async def test_strided(dut):
    """Random strided and unit-stride mix (positive, negative and zero strides)."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1100)
    env, model, sub = await setup(dut, geo, rng)
    sub.write_if.w_channel.set_pause_generator(backpressure(rng, 0.2))
    sub.read_if.r_channel.set_pause_generator(backpressure(rng, 0.2))
    prog = []
    for _ in range(int(os.environ.get("LSU_NRAND", "120")) // 2):
        kind = rng.choice(["ld", "st"])
        base = 0 if kind == "ld" else 16
        if rng.random() < 0.7:
            prog.append(random_strided(rng, geo, kind, 0x3000, base))
        else:
            prog.append(random_access(rng, geo, kind, 0x3000, base))
    await run_program(env, model, prog)
    await check_state(env, model, sub)


@cocotb.test()
async def test_strided_misaligned(dut):
    """Misaligned strided element: precise trap, lowest element, no access."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1200)
    env, model, sub = await setup(dut, geo, rng)
    env.commit_enable = False
    cases = [
        (Instr("ld", 0, 32, 1, 4, 0x102, funct=FUNCT_STRIDED, stride=8), 0),
        (Instr("ld", 0, 64, 1, 2, 0x100, funct=FUNCT_STRIDED, stride=12), 1),
        (Instr("st", 16, 16, 1, 3, 0x101, funct=FUNCT_STRIDED, stride=2), 0),
        (Instr("st", 16, 32, 1, 5, 0x100, funct=FUNCT_STRIDED, stride=-6), 1),
    ]
    for ins, _ in cases:
        await env.issue(ins)
    await ClockCycles(dut.clk, 30)
    for ins, elem in cases:
        assert ins.cpl == (1, 0, CAUSE_MISALIGNED, elem if ins.kind == "ld" else 0), \
            f"{ins}: {ins.cpl}"
    assert env.ar_log == [] and env.aw_log == []
    # one element: the stride does not matter
    one = Instr("ld", 8, 32, 1, 1, 0x204, funct=FUNCT_STRIDED, stride=3)
    env.flush_req = True
    await ClockCycles(dut.clk, 3)
    env.commit_enable = True
    await run_program(env, model, [one])
    await check_state(env, model, sub)


@cocotb.test()
async def test_strided_order(dut):
    """Strided loads wait for every older store; loads wait for older strided stores."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1300)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=2)
    # unit-stride store, then a strided load whose elements hit it although
    # [base, base + VL * SEW/8) does not
    st1 = Instr("st", 16, 32, 1, 4, 0x1000)
    ld1 = Instr("ld", 0, 32, 1, 4, 0x0F00, funct=FUNCT_STRIDED, stride=0x80)
    # strided store, then a unit-stride load of one of its elements
    st2 = Instr("st", 24, 64, 1, 3, 0x2000, funct=FUNCT_STRIDED, stride=0x100)
    ld2 = Instr("ld", 8, 64, 1, 1, 0x2200)
    # the stores cannot read their data (no VRF read grant) for a while: a
    # load that did not wait would read memory first
    for st, ld in ((st1, ld1), (st2, ld2)):
        dut.rd_gnt_en.value = 0
        await env.issue(st)
        await env.issue(ld)
        await ClockCycles(dut.clk, 40)
        dut.rd_gnt_en.value = 1
        assert await env.wait_all()
        model.store(st)
        model.load(ld)
    dut._log.info(f"AR {env.ar_times} AW {env.aw_times}")
    await check_state(env, model, sub)
