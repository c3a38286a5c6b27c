"""Residue modulo 15 against Python's % operator."""

import random

import cocotb
from cocotb.triggers import Timer

from tb_util import harness_ports, iterations

N_RANDOM = iterations(full=3000, ci=600)


# harness ports: prefix, width
INSTANCES = [("res64", 64), ("res27", 27), ("res4", 4)]


@cocotb.test()
async def test_residue15(dut):
    dut = harness_ports(dut, "comb")
    for prefix, width in INSTANCES:
        await check_instance(getattr(dut, f"{prefix}_data_i"), getattr(dut, f"{prefix}_res_o"),
                             width)


async def check_instance(data_i, res_o, width):
    assert len(data_i) == width
    rng = random.Random(15 + width)
    mask = (1 << width) - 1
    values = [0, mask, 15 % (mask + 1), 1, mask >> 1]
    values += [(1 << b) for b in range(width)]
    values += [(15 * rng.getrandbits(width)) & mask for _ in range(200)]
    values += [rng.getrandbits(width) for _ in range(N_RANDOM)]
    for v in values:
        data_i.value = v
        await Timer(1, unit="ns")
        got = int(res_o.value)
        assert got == v % 15, f"width {width}: residue of {v:#x}: got {got}, expected {v % 15}"
