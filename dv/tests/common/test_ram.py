"""ogv_ram_1rw / ogv_ram_1wnr against a Python dict.

Random reads and writes over the whole address range; read data is checked
the cycle after the read and must hold until the next read of that port. For
ogv_ram_1wnr, every read port reads independently and a read of the address
written in the same cycle must return the old word.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.clock import Clock

N_CYCLES = 3000


def split(value: int, n: int, w: int):
    return [(value >> (i * w)) & ((1 << w) - 1) for i in range(n)]


def join(items, w: int) -> int:
    v = 0
    for i, x in enumerate(items):
        v |= x << (i * w)
    return v


@cocotb.test()
async def test_ram(dut):
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    one_rw = hasattr(dut, "en_i")
    nread = 1 if one_rw else int(dut.NREAD.value)
    aw = max(1, (depth - 1).bit_length())
    rng = random.Random(width * 7 + depth + nread)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    mem = {}
    held = [None] * nread  # value each read port must show
    pending = [None] * nread  # expected data of reads done last cycle
    if one_rw:
        dut.en_i.value = 0
        dut.we_i.value = 0
        dut.addr_i.value = 0
        dut.wdata_i.value = 0
    else:
        dut.we_i.value = 0
        dut.re_i.value = 0
        dut.waddr_i.value = 0
        dut.raddr_i.value = 0
        dut.wdata_i.value = 0
    # fill every word first so that reads have defined contents
    for a in range(depth):
        await FallingEdge(dut.clk)
        d = rng.getrandbits(width)
        if one_rw:
            dut.en_i.value = 1
            dut.we_i.value = 1
            dut.addr_i.value = a
        else:
            dut.we_i.value = 1
            dut.waddr_i.value = a
        dut.wdata_i.value = d
        mem[a] = d
    await FallingEdge(dut.clk)
    if one_rw:
        dut.en_i.value = 0
    else:
        dut.we_i.value = 0
    reads = 0
    same_addr = 0
    for cyc in range(N_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for p in range(nread):
            if pending[p] is not None:
                held[p] = pending[p]
                pending[p] = None
        if one_rw:
            got = [int(dut.rdata_o.value)]
        else:
            got = split(int(dut.rdata_o.value), nread, width)
        for p in range(nread):
            if held[p] is not None:
                assert got[p] == held[p], f"cycle {cyc} port {p}: {got[p]:#x} != {held[p]:#x}"
        await FallingEdge(dut.clk)
        if one_rw:
            en = rng.random() < 0.8
            we = en and rng.random() < 0.4
            a = rng.randrange(depth)
            d = rng.getrandbits(width)
            dut.en_i.value = int(en)
            dut.we_i.value = int(we)
            dut.addr_i.value = a
            dut.wdata_i.value = d
            if en and not we:
                pending[0] = mem[a]
                reads += 1
            if en and we:
                mem[a] = d
                held[0] = None  # unspecified after a write cycle
        else:
            we = rng.random() < 0.5
            wa = rng.randrange(depth)
            d = rng.getrandbits(width)
            re = [rng.random() < 0.6 for _ in range(nread)]
            ra = [wa if (we and rng.random() < 0.2) else rng.randrange(depth) for _ in range(nread)]
            dut.we_i.value = int(we)
            dut.waddr_i.value = wa
            dut.wdata_i.value = d
            dut.re_i.value = join([int(x) for x in re], 1)
            dut.raddr_i.value = join(ra, aw)
            for p in range(nread):
                if re[p]:
                    pending[p] = mem[ra[p]]  # old word even when written now
                    reads += 1
                    same_addr += int(we and ra[p] == wa)
            if we:
                mem[wa] = d
    assert reads > N_CYCLES // 3
    if not one_rw:
        assert same_addr > 10, "read-during-write case not exercised"
