"""ogv_ram_1rw / ogv_ram_1wnr against a Python dict.

Random reads and writes over the whole address range; read data is checked
the cycle after the read and must hold until the next read of that port. For
ogv_ram_1wnr, every read port reads independently and a read of the address
written in the same cycle must return the old word. On the ogv_cells_tb
harness every RAM variant runs in turn on the shared clock.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.clock import Clock

from tb_util import iterations, variants

N_CYCLES = iterations(full=3000, ci=1000)


def split(value: int, n: int, w: int):
    return [(value >> (i * w)) & ((1 << w) - 1) for i in range(n)]


def join(items, w: int) -> int:
    v = 0
    for i, x in enumerate(items):
        v |= x << (i * w)
    return v


def idle(p, one_rw):
    if one_rw:
        p.en_i.value = 0
        p.we_i.value = 0
        p.addr_i.value = 0
        p.wdata_i.value = 0
    else:
        p.we_i.value = 0
        p.re_i.value = 0
        p.waddr_i.value = 0
        p.raddr_i.value = 0
        p.wdata_i.value = 0


@cocotb.test()
async def test_ram(dut):
    cells = variants(dut, "ram", {"WIDTH": None, "DEPTH": None, "NREAD": 1})
    harness = cells[0][0] != "top"
    clk = dut.ram_clk if harness else dut.clk
    for _, p, _ in cells:
        idle(p, p.has("en_i"))
    cocotb.start_soon(Clock(clk, 10, unit="ns").start())
    for name, p, params in cells:
        await run_ram(name, p, clk, params["WIDTH"], params["DEPTH"], params.get("NREAD", 1))


async def run_ram(name, p, clk, width, depth, nread):
    one_rw = p.has("en_i")
    if one_rw:
        nread = 1
    assert len(p.wdata_i) == width, f"{name}: wdata_i is {len(p.wdata_i)} bits, not {width}"
    aw = max(1, (depth - 1).bit_length())
    rng = random.Random(width * 7 + depth + nread)
    mem = {}
    held = [None] * nread  # value each read port must show
    pending = [None] * nread  # expected data of reads done last cycle
    # fill every word first so that reads have defined contents
    for a in range(depth):
        await FallingEdge(clk)
        d = rng.getrandbits(width)
        if one_rw:
            p.en_i.value = 1
            p.we_i.value = 1
            p.addr_i.value = a
        else:
            p.we_i.value = 1
            p.waddr_i.value = a
        p.wdata_i.value = d
        mem[a] = d
    await FallingEdge(clk)
    if one_rw:
        p.en_i.value = 0
    else:
        p.we_i.value = 0
    reads = 0
    same_addr = 0
    for cyc in range(N_CYCLES):
        await RisingEdge(clk)
        await ReadOnly()
        for port in range(nread):
            if pending[port] is not None:
                held[port] = pending[port]
                pending[port] = None
        if one_rw:
            got = [int(p.rdata_o.value)]
        else:
            got = split(int(p.rdata_o.value), nread, width)
        for port in range(nread):
            if held[port] is not None:
                assert got[port] == held[port], \
                    f"{name} cycle {cyc} port {port}: {got[port]:#x} != {held[port]:#x}"
        await FallingEdge(clk)
        if one_rw:
            en = rng.random() < 0.8
            we = en and rng.random() < 0.4
            a = rng.randrange(depth)
            d = rng.getrandbits(width)
            p.en_i.value = int(en)
            p.we_i.value = int(we)
            p.addr_i.value = a
            p.wdata_i.value = d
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
            p.we_i.value = int(we)
            p.waddr_i.value = wa
            p.wdata_i.value = d
            p.re_i.value = join([int(x) for x in re], 1)
            p.raddr_i.value = join(ra, aw)
            for port in range(nread):
                if re[port]:
                    pending[port] = mem[ra[port]]  # old word even when written now
                    reads += 1
                    same_addr += int(we and ra[port] == wa)
            if we:
                mem[wa] = d
    await FallingEdge(clk)
    idle(p, one_rw)
    assert reads > N_CYCLES // 3, f"{name}: too few reads"
    if not one_rw:
        assert same_addr > 10, f"{name}: read-during-write case not exercised"
