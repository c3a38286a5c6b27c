"""Handshake crossing with a reset of one side alone (ogv_sync_handshake in ogv_sync_tb).

Expected behaviour, from the common-cell chapter (Clock and reset crossings):
dst_valid_o rises at the third dst_clk edge after the src_clk edge that
accepts a transfer, and src_ready_o at the second src_clk edge after the
third dst_clk edge after the third src_clk edge after that (in simulation no
synchronizer resolves late); a reset of one side alone while no transfer is
pending, whether the crossing is idle or still returning to idle after the
last capture, captures and delivers no word, and every later transfer
arrives once, in order. Three clock pairs (source slower, four times faster
and four times slower than the destination), each side reset after one, two
and three transfers (the last word delivered), at several delays after the
delivery and once idle.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from tb_util import harness_ports

# (src period, dst period, dst start offset) in ps; no two edges coincide
CLOCKS = [(10000, 7300, 3050), (2500, 10000, 1130), (10000, 2500, 770)]
# source cycles from the delivery of the last word to the reset ("idle":
# after src_ready_o has returned)
RESET_DELAYS = [0, 1, 2, 4, 7, "idle"]
N_AFTER = 3


def now():
    return get_sim_time(unit="ps")


class Hs:
    """Driver and monitors of the handshake ports of the harness."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.src_edges = []
        self.dst_edges = []
        self.deliveries = []  # (time of the dst edge, word)
        self.ready_rises = []  # times of the src edges after which ready went high
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._src_mon()), cocotb.start_soon(self._dst_mon())]

    def stop(self):
        for t in self.tasks:
            t.cancel()

    async def _src_mon(self):
        prev = None
        while True:
            await RisingEdge(self.dut.src_clk)
            t = now()
            await ReadOnly()
            self.src_edges.append(t)
            r = int(self.dut.src_ready_o.value)
            if r and prev == 0:
                self.ready_rises.append(t)
            prev = r

    async def _dst_mon(self):
        while True:
            await RisingEdge(self.dut.dst_clk)
            t = now()
            await ReadOnly()
            self.dst_edges.append(t)
            if int(self.dut.dst_valid_o.value):
                self.deliveries.append((t, int(self.dut.dst_data_o.value)))

    async def send(self, word):
        """One transfer; returns the time of the accepting src_clk edge."""
        dut = self.dut
        await FallingEdge(dut.src_clk)
        for _ in range(200):
            if int(dut.src_ready_o.value):
                break
            await FallingEdge(dut.src_clk)
        else:
            raise AssertionError("src_ready_o not high within 200 source cycles")
        dut.src_valid_i.value = 1
        dut.src_data_i.value = word
        await RisingEdge(dut.src_clk)
        t_acc = now()
        await FallingEdge(dut.src_clk)
        dut.src_valid_i.value = 0
        dut.src_data_i.value = self.rng.getrandbits(16)
        return t_acc

    async def wait_delivery(self, n_before):
        for _ in range(200):
            if len(self.deliveries) > n_before:
                return self.deliveries[n_before]
            await RisingEdge(self.dut.dst_clk)
        raise AssertionError("no delivery within 200 destination cycles")


def nth_after(edges, t, n):
    """The n-th edge strictly after time t."""
    later = [e for e in edges if e > t]
    return later[n - 1] if len(later) >= n else None


async def transfer(hs, word, label):
    """One transfer, checked against the chapter's latency figures."""
    n0 = len(hs.deliveries)
    t_acc = await hs.send(word)
    t_val, got = await hs.wait_delivery(n0)
    assert got == word, f"{label}: delivered {got:#06x}, sent {word:#06x}"
    exp_val = nth_after(hs.dst_edges, t_acc, 3)
    assert t_val == exp_val, (f"{label}: dst_valid_o at {t_val} ps, expected the third "
                              f"destination edge after the accept at {t_acc} ps ({exp_val} ps)")
    for _ in range(200):
        if any(r > t_acc for r in hs.ready_rises):
            break
        await RisingEdge(hs.dut.src_clk)
        await ReadOnly()
    assert any(r > t_acc for r in hs.ready_rises), f"{label}: src_ready_o did not return"
    t_rdy = min(r for r in hs.ready_rises if r > t_acc)
    s3 = nth_after(hs.src_edges, t_val, 3)
    f3 = nth_after(hs.dst_edges, s3, 3)
    g2 = nth_after(hs.src_edges, f3, 2)
    assert t_rdy == g2, f"{label}: src_ready_o returned at {t_rdy} ps, expected {g2} ps"
    return t_acc, t_val, t_rdy


async def pulse_reset(dut, side, cycles):
    """Reset of one side: its asynchronous reset low for `cycles` of its clock."""
    clk = dut.src_clk if side == "src" else dut.dst_clk
    arst = dut.src_arst_ni if side == "src" else dut.dst_arst_ni
    rst = dut.src_rst_no if side == "src" else dut.dst_rst_no
    await FallingEdge(clk)
    arst.value = 0
    await ClockCycles(clk, cycles)
    await FallingEdge(clk)
    arst.value = 1
    for _ in range(10):
        await RisingEdge(clk)
        await ReadOnly()
        if int(rst.value):
            return
    raise AssertionError(f"{side} reset not released")


@cocotb.test()
async def test_sync_reset(dut):
    log = dut._log
    dut = harness_ports(dut, "sync")
    rng = random.Random(41)
    for s in (dut.src_level_i, dut.src_pulse_i, dut.src_valid_i, dut.gate_en_i,
              dut.gate_test_en_i):
        s.value = 0
    dut.src_data_i.value = 0
    cost = []
    for src_ps, dst_ps, offset in CLOCKS:
        dut.src_arst_ni.value = 0
        dut.dst_arst_ni.value = 0
        src_clk = Clock(dut.src_clk, src_ps, unit="ps")
        dst_clk = Clock(dut.dst_clk, dst_ps, unit="ps")
        src_clk.start()
        await Timer(offset, unit="ps")
        dst_clk.start()
        hs = Hs(dut, rng)
        await ClockCycles(dut.src_clk, 4)
        await ClockCycles(dut.dst_clk, 4)
        await FallingEdge(dut.src_clk)
        dut.src_arst_ni.value = 1
        dut.dst_arst_ni.value = 1
        hs.start()
        await ClockCycles(dut.src_clk, 12)
        await ClockCycles(dut.dst_clk, 12)
        assert not hs.deliveries, "a word delivered after the reset of both sides"
        assert int(dut.src_ready_o.value) == 1, "src_ready_o low after the reset of both sides"
        clocks = f"src {src_ps} ps, dst {dst_ps} ps"
        sent = []
        for side in ("src", "dst"):
            for n_before in (1, 2, 3):
                for delay in RESET_DELAYS:
                    label = f"{clocks}, {side} reset after {n_before} transfers, delay {delay}"
                    for k in range(n_before):
                        w = rng.getrandbits(16)
                        sent.append(w)
                        if delay == "idle" or k < n_before - 1:
                            t_acc, t_val, t_rdy = await transfer(hs, w, label)
                            cost.append((src_ps, dst_ps, t_val - t_acc, t_rdy - t_acc))
                        else:
                            n0 = len(hs.deliveries)
                            await hs.send(w)
                            await hs.wait_delivery(n0)
                    if delay not in (0, "idle"):
                        await ClockCycles(dut.src_clk, delay)
                    n_del = len(hs.deliveries)
                    await pulse_reset(dut, side, 3 + rng.randrange(3))
                    await ClockCycles(dut.src_clk, 20)
                    await ClockCycles(dut.dst_clk, 20)
                    assert len(hs.deliveries) == n_del, (
                        f"{label}: {len(hs.deliveries) - n_del} word(s) delivered with no "
                        f"transfer (last {hs.deliveries[-1][1]:#06x})")
                    assert int(dut.src_ready_o.value) == 1, f"{label}: src_ready_o low after it"
                    for _ in range(N_AFTER):
                        w = rng.getrandbits(16)
                        sent.append(w)
                        await transfer(hs, w, label + ", after the reset")
        await ClockCycles(dut.dst_clk, 10)
        got = [w for _, w in hs.deliveries]
        assert got == sent, f"{clocks}: words lost, duplicated or reordered"
        hs.stop()
        src_clk.stop()
        dst_clk.stop()
        lat = [c[2:] for c in cost if c[:2] == (src_ps, dst_ps)]
        log.info(f"{clocks}: {len(sent)} words; after the accepting edge dst_valid_o "
                      f"{min(v for v, _ in lat) / 1000:.2f} to {max(v for v, _ in lat) / 1000:.2f}"
                      f" ns, src_ready_o {min(r for _, r in lat) / 1000:.2f} to "
                      f"{max(r for _, r in lat) / 1000:.2f} ns")
