"""Shared set-up and checks of the load-store unit tests (ogv_lsu through
ogv_lsu_harness).

Expected memory and register contents come from the byte-level model in
lsu_env.py, written from the programming model; expected fault elements are
computed in Python from the access geometry.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from lat_sub import LatSub
from lsu_ram import LsuRam
from lsu_env import Geometry, Instr, LsuEnv, Model, access_fault

CONFIG = int(os.environ.get("LSU_CONFIG", "0"))
SEED = int(os.environ.get("LSU_SEED", "1"))
MEM_SIZE = 1 << 16
# a test that has not finished after this much simulated time fails (hang)
TEST_TIMEOUT_US = 400


async def setup(dut, geo, rng, use_ram=True, **sub_args):
    env = LsuEnv(dut, geo, dut._log)
    env.init_signals()
    mem = bytearray(rng.randbytes(MEM_SIZE))
    # both memories return reads of different IDs out of order by default
    if use_ram:
        sub = LsuRam(dut, bytearray(mem), random.Random(f"{SEED}:ram"))
    else:
        sub = LatSub(dut, mem, geo.bb, seed=SEED, **sub_args)
        sub.init()
    # reset is driven high, then low, before the first clock edge: with a
    # random initial value of rst_ni, a clock edge at time 0 would let the
    # bound checkers sample random state (and the bus models see no reset)
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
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


async def store_then_load(dut, env, model, pairs, hold=40):
    """For each (store, load) pair: issues the store and then the load with
    the VRF read grant withheld for hold cycles (the store cannot read its
    data, so a load that did not wait for it would read memory first), waits
    for both and applies them to the model."""
    for st, ld in pairs:
        dut.rd_gnt_en.value = 0
        await env.issue(st)
        await env.issue(ld)
        await ClockCycles(dut.clk, hold)
        dut.rd_gnt_en.value = 1
        assert await env.wait_all()
        model.store(st)
        model.load(ld)


def order_counts(sub):
    """Bursts that overtook an older one of another ID, and interleaved beats."""
    rd = sub.read_if if isinstance(sub, LsuRam) else sub
    return rd.reordered, rd.interleaved


def b_order_count(sub):
    """B responses sent while an older one of another ID was held."""
    return sub.write_if.reordered if isinstance(sub, LsuRam) else sub.b_reordered


async def check_state(env, model, sub):
    env.dut._log.info("memory: %d read bursts out of AR order, %d interleaved R beats, "
                      "%d B responses out of order", *order_counts(sub), b_order_count(sub))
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


async def axpy_stream(dut, geo, rng, n_elem, x_base, y_base):
    """Streams the memory pattern of a unit-stride FP32 axpy (per LMUL-8 strip:
    load x, load y, store y) against a subordinate with a 100-cycle read
    latency. Returns (R beats, cycles from the first AR handshake to the last R
    beat, cycles from the first to the last R beat, most read bursts
    outstanding). The figure's memory has one fixed latency, so its bursts
    return in AR order, with no gaps (test plan, Memory order)."""
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=100, order="in_order",
                                  jitter=0, r_gap=0)
    vl = 8 * geo.vlen // 32
    nbytes = vl * 4
    prog = []
    for s in range(n_elem // vl):
        # loads write v0..v15, the store reads v16..v23: the harness scoreboard
        # reports every beat ready, so the groups must not alias
        gx, gy = (0, 8) if s % 2 == 0 else (8, 0)
        prog.append(Instr("ld", gx, 32, 8, vl, x_base + s * nbytes))
        prog.append(Instr("ld", gy, 32, 8, vl, y_base + s * nbytes))
        prog.append(Instr("st", 16, 32, 8, vl, y_base + s * nbytes))
    st = {"first_ar": None, "first_r": None, "last_r": None, "beats": 0, "out": 0, "max_out": 0}

    async def watch():
        cyc = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cyc += 1
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                if st["first_ar"] is None:
                    st["first_ar"] = cyc
                st["out"] += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                if st["first_r"] is None:
                    st["first_r"] = cyc
                st["last_r"] = cyc
                st["beats"] += 1
                if int(dut.m_axi_rlast.value):
                    st["out"] -= 1
            st["max_out"] = max(st["max_out"], st["out"])
    cocotb.start_soon(watch())
    await run_program(env, model, prog)
    await check_state(env, model, sub)
    assert st["beats"] == sum(n for _, n, _ in env.ar_log), "R beats differ from AR beats"
    return (st["beats"], st["last_r"] - st["first_ar"] + 1, st["last_r"] - st["first_r"] + 1,
            st["max_out"])


async def throughput_case(dut, name, x_base, y_base):
    """Measures the axpy stream of the configuration and checks the target."""
    geo = Geometry(CONFIG)
    n_elem = 4096 if CONFIG == 0 else 1024
    rng = random.Random(SEED + 700)
    beats, window, steady, max_out = await axpy_stream(dut, geo, rng, n_elem, x_base, y_base)
    busy = beats / window
    dut._log.info(f"axpy {name}: {beats} R beats in {window} cycles (first AR to last R) "
                  f"= {busy:.3f} busy; {beats / steady:.3f} from the first R beat; "
                  f"{max_out} bursts outstanding at most")
    # the stream keeps the configuration's read-burst limit in flight
    assert max_out == geo.nrd_out, f"{name}: {max_out} bursts outstanding at most"
    if CONFIG == 0:
        # the target is set at the edge-inference configuration only
        assert busy >= 0.85, f"{name}: R-beat busy {busy:.3f} below the specification's 0.85"


async def restore_group(env, model, ins):
    """Writes the destination group of a trapped load back from the model, as
    the history buffer restores it at the top level."""
    geo = env.geo
    first = ins.vd * geo.bpr
    for s in range(first, first + ins.lmul * geo.bpr):
        await env.vrf_write(s, model.vrf[s * geo.bb:(s + 1) * geo.bb])


async def run_checked(env, model, prog, regions, rd_err=None, timeout=20000):
    """Runs a program whose accesses may fault. Instructions are issued in
    batches that end at the next one the model expects to fault; the older
    ones must complete OK and commit, the faulting one must report the model's
    cause and element and is then flushed (a trapped load's destination is
    written back from the model). Returns the faulted instructions."""
    faulted = []
    i = 0
    while i < len(prog):
        batch = []
        exp = None
        while i < len(prog) and exp is None:
            ins = prog[i]
            i += 1
            batch.append(ins)
            exp = access_fault(ins, regions, env.geo.bb, rd_err)
        for ins in batch:
            await env.issue(ins)
        for _ in range(timeout):
            await RisingEdge(env.dut.clk)
            if all(x.cpl is not None for x in batch):
                break
        for ins in batch[:-1] if exp else batch:
            assert ins.cpl == (0, 0, 0, 0), f"{ins}: completion {ins.cpl}, expected OK"
        if exp:
            last = batch[-1]
            assert last.cpl == (1, 0) + exp, f"{last}: completion {last.cpl}, expected {exp}"
            for _ in range(timeout):
                await RisingEdge(env.dut.clk)
                if env.next_commit >= len(env.prog) - 1:
                    break
            env.flush_req = True
            await ClockCycles(env.dut.clk, 3)
            faulted.append(last)
        assert await env.wait_all(timeout), "program did not complete"
        for ins in batch[:-1] if exp else batch:
            if ins.kind == "ld":
                model.load(ins)
            else:
                model.store(ins)
        if exp and batch[-1].kind == "ld":
            await restore_group(env, model, batch[-1])
    return faulted


async def set_regions(env, regions):
    for idx, r in enumerate(regions):
        await env.mpu_write(idx, r)

