"""Leading-zero counter against a Python count."""

import random

import cocotb
from cocotb.triggers import Timer

from tb_util import harness_ports, iterations

N_RANDOM = iterations(full=2000, ci=500)


def lzc(v: int, width: int) -> int:
    return width - v.bit_length()


# harness ports: prefix, width
INSTANCES = [("lzc64", 64), ("lzc53", 53), ("lzc1", 1)]


@cocotb.test()
async def test_lzc(dut):
    dut = harness_ports(dut, "comb")
    for prefix, width in INSTANCES:
        await check_instance(getattr(dut, f"{prefix}_data_i"), getattr(dut, f"{prefix}_cnt_o"),
                             getattr(dut, f"{prefix}_zero_o"), width)


async def check_instance(data_i, cnt_o, zero_o, width):
    assert len(data_i) == width
    rng = random.Random(7 + width)
    values = [0, (1 << width) - 1]
    values += [1 << b for b in range(width)]
    values += [((1 << width) - 1) >> s for s in range(width)]
    # random words with a random number of leading zeros
    for _ in range(N_RANDOM):
        top = rng.randrange(width + 1)
        values.append(rng.getrandbits(top) if top else 0)
    for v in values:
        data_i.value = v
        await Timer(1, unit="ns")
        assert int(zero_o.value) == (v == 0), f"width {width}: zero_o for {v:#x}"
        got = int(cnt_o.value)
        exp = lzc(v, width)
        assert got == exp, f"width {width}: lzc of {v:#x}: got {got}, expected {exp}"
