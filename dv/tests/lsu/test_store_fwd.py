"""Load-store unit: store-data forwarding. A store beat that is not written is
taken from a result bus that carries its slot and generation (FMA early and
final: the parity; misc: the whole generation), with one read event in the
cycle after the bus cycle (the event is registered); copies of the other parity, of another slot or (misc, with more
than two generations) of another generation of the same parity are not
taken; a forwarded beat has no ECC status; a store that took a forwarded
beat and is flushed writes nothing."""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from lsu_env import Geometry, Instr
from lsu_tb import CONFIG, SEED, setup, check_state, mem_image, TEST_TIMEOUT_US

PERIOD_PS = 2500


def cycle_now():
    return get_sim_time("ps") // PERIOD_PS


class Sampler:
    """Cycles (by simulation time) of store read events and completions."""

    def __init__(self, dut):
        self.dut = dut
        self.evts = []
        self.cpls = []

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            c = cycle_now()
            if int(d.st_evt_valid.value):
                self.evts.append(c)
            if int(d.st_cpl_valid.value):
                self.cpls.append(c)


async def drive_bus(dut, bus, slot, gen, data, cycles=1):
    """Drives one result bus for `cycles` cycles from the next cycle on;
    returns the first bus cycle."""
    await RisingEdge(dut.clk)
    c0 = cycle_now()
    dut.fwd_bus.value = bus
    dut.fwd_slot.value = slot
    dut.fwd_gen.value = gen
    dut.fwd_data.value = int.from_bytes(data, "little")
    dut.fwd_valid.value = 1
    await ClockCycles(dut.clk, cycles)
    dut.fwd_valid.value = 0
    return c0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_store_fwd(dut):
    """Store beats taken from every result bus: data, read event and
    completion cycle, no ECC status, parity and slot match, flush."""
    geo = Geometry(CONFIG)
    rng = random.Random(SEED + 1300)
    env, model, sub = await setup(dut, geo, rng, use_ram=False, latency=10)
    smp = Sampler(dut)
    cocotb.start_soon(smp.run())
    nfma = 2 if CONFIG == 0 else 1
    nbus = 2 * nfma + 1
    bpr = geo.bpr
    # generation width of the harness's scoreboard view (bits per beat)
    gen_w = len(dut.sb_hold_gen)
    # one case per bus, then a case with the held word marked uncorrectable
    # and a case whose store is flushed after it took the forwarded beat
    cases = [dict(bus=b) for b in range(nbus)]
    cases.append(dict(bus=nbus - 1, ue=True))
    cases.append(dict(bus=0, flush=True))
    for k, case in enumerate(cases):
        bus = case["bus"]
        vd = 2 + 2 * k
        st = Instr("st", vd, 32, 1, geo.vlen // 32, 0x3000 + 0x100 * k)
        gens = [rng.getrandbits(gen_w) for _ in range(bpr)]
        st.par = sum(g << (gen_w * b) for b, g in enumerate(gens))
        j = k % bpr  # the held beat
        slot = vd * bpr + j
        gen = gens[j]
        dut.sb_hold_slot.value = slot
        dut.sb_hold_gen.value = gen
        dut.sb_hold.value = 1
        if case.get("ue"):
            dut.ue_en.value = 1
            dut.ue_slot.value = slot
        if case.get("flush"):
            env.commit_enable = False
        mem_before = mem_image(sub)
        n0 = len(smp.evts)
        await env.issue(st)
        await ClockCycles(dut.clk, 20)
        assert len(smp.evts) - n0 == j, (
            f"bus {bus}: {len(smp.evts) - n0} reads before the held beat {j}")
        assert st.cpl is None, "store completed with its held beat unread"
        # copies of the other generation parity and of another slot
        junk = rng.randbytes(geo.bb)
        await drive_bus(dut, bus, slot, gen ^ 1, junk)
        await drive_bus(dut, bus, slot ^ 1, gen, junk)
        if bus == nbus - 1 and gen_w > 1:
            # the misc pipe may show a younger generation of the same parity
            await drive_bus(dut, bus, slot, gen ^ 2, junk)
        await ClockCycles(dut.clk, 5)
        assert len(smp.evts) - n0 == j, f"bus {bus}: a copy of another beat was taken"
        # the beat itself (the misc bus holds it for three cycles, as its pipe
        # does while its write waits)
        data = rng.randbytes(geo.bb)
        c0 = await drive_bus(dut, bus, slot, gen, data, 3 if bus == nbus - 1 else 1)
        for _ in range(60):
            await RisingEdge(dut.clk)
            if st.cpl is not None:
                break
        assert st.cpl == (0, 0, 0, 0), f"bus {bus}: store completion {st.cpl}"
        evts = smp.evts[n0:]
        assert len(evts) == bpr, f"bus {bus}: {len(evts)} read events for {bpr} beats"
        # the take is in the bus cycle, its read event (registered) one cycle later
        assert evts[j] == c0 + 1, f"bus {bus}: read event in cycle {evts[j]}, bus in {c0}"
        if j == bpr - 1:
            # data in the buffer a cycle after the take, completion two later
            assert smp.cpls[-1] == c0 + 3, (
                f"bus {bus}: completion in cycle {smp.cpls[-1]}, bus in {c0}")
        dut._log.info("bus %d beat %d: read event a cycle after the bus, completion %d cycles after",
                      bus, j, smp.cpls[-1] - c0)
        # the producer's write of the beat: the VRF gets the forwarded value
        await RisingEdge(dut.clk)
        dut.sb_hold.value = 0
        dut.ue_en.value = 0
        await env.vrf_write(slot, data)
        off = slot * geo.bb
        model.vrf[off:off + geo.bb] = data
        if case.get("flush"):
            env.flush_req = True
            await ClockCycles(dut.clk, 5)
            env.commit_enable = True
            assert await env.wait_all()
            assert mem_image(sub) == mem_before, "a flushed store wrote memory"
            assert not env.aw_log or all(a < 0x3000 + 0x100 * k or a >= 0x3000 + 0x100 * (k + 1)
                                         for a, _ in env.aw_log), "a flushed store reached AW"
        else:
            assert await env.wait_all()
            model.store(st)
    await check_state(env, model, sub)
