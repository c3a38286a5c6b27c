"""ogv_arb_rr (N = 5, 4, 1) against a Python round-robin model; ogv_arb_fixed
(N = 5) against lowest-index-wins.

Random requests (held requesters and fresh ones) and random advance. The
model keeps the priority pointer: the grant goes to the first requester at
or after it, and an advanced grant moves it one past the granted index. The
bound checkers (one-hot, grant to a requester, fairness) run all along.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_util import harness_ports, iterations, start_clock_and_reset

N_CYCLES = iterations(full=3000, ci=1000)


class RoundRobinModel:
    """Priority pointer; grant to the first requester at or after it."""

    def __init__(self, n):
        self.n = n
        self.ptr = 0

    def grant(self, req):
        for k in range(self.n):
            i = (self.ptr + k) % self.n
            if (req >> i) & 1:
                return i
        return None

    def advance(self, granted):
        self.ptr = (granted + 1) % self.n


def check_rr(name, model, req, adv, gnt, idx, valid, cyc):
    exp = model.grant(req)
    assert int(valid.value) == (exp is not None), f"{name} cycle {cyc}: valid"
    if exp is None:
        assert int(gnt.value) == 0, f"{name} cycle {cyc}: grant without request"
        return None
    assert int(gnt.value) == 1 << exp, f"{name} cycle {cyc}: grant, expected {exp}"
    assert int(idx.value) == exp, f"{name} cycle {cyc}: index"
    if adv:
        model.advance(exp)
    return exp


@cocotb.test()
async def test_arb(dut):
    dut = harness_ports(dut, "arb")
    n = len(dut.req_i)
    rng = random.Random(n)
    dut.req_i.value = 0
    dut.adv_i.value = 0
    await start_clock_and_reset(dut, dut.clk, dut.rst_ni)
    rr5, rr4, rr1 = RoundRobinModel(5), RoundRobinModel(4), RoundRobinModel(1)
    grants = [0] * n
    for cyc in range(N_CYCLES):
        await FallingEdge(dut.clk)
        req = rng.getrandbits(n) if rng.random() < 0.7 else (1 << n) - 1
        adv = rng.random() < 0.8
        dut.req_i.value = req
        dut.adv_i.value = int(adv)
        await ReadOnly()
        g = check_rr("rr5", rr5, req, adv, dut.gnt_o, dut.gnt_idx_o, dut.gnt_valid_o, cyc)
        if g is not None and adv:
            grants[g] += 1
        check_rr("rr4", rr4, req & 0xF, adv, dut.rr4_gnt_o, dut.rr4_gnt_idx_o,
                 dut.rr4_gnt_valid_o, cyc)
        check_rr("rr1", rr1, req & 1, adv, dut.rr1_gnt_o, dut.rr1_gnt_idx_o,
                 dut.rr1_gnt_valid_o, cyc)
        assert int(dut.fix_gnt_valid_o.value) == (req != 0)
        if req:
            low = (req & -req).bit_length() - 1
            assert int(dut.fix_gnt_o.value) == 1 << low, f"cycle {cyc}: fixed grant"
            assert int(dut.fix_gnt_idx_o.value) == low
        else:
            assert int(dut.fix_gnt_o.value) == 0
        await RisingEdge(dut.clk)
    assert min(grants) > 0
