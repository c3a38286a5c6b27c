"""Index-group set-up and the batch driver shared by the gather and scatter
tests of the load-store unit."""

from cocotb.triggers import RisingEdge

from lsu_env import FUNCT_INDEXED
from lsu_tb import run_program


async def write_index(env, model, ins):
    """Writes ins.idx (unsigned, width SEW) into the index group VS2 of the
    harness's register file and of the model, keeping the other bytes."""
    geo = env.geo
    esz = ins.sew // 8
    g = model.group_off(ins.vs2)
    for i, v in enumerate(ins.idx):
        model.vrf[g + i * esz:g + (i + 1) * esz] = v.to_bytes(esz, "little")
    first = ins.vs2 * geo.bpr
    nbeats = -(-len(ins.idx) * esz // geo.bb)
    for s in range(first, first + nbeats):
        await env.vrf_write(s, model.vrf[s * geo.bb:(s + 1) * geo.bb])


def is_gather(ins):
    return ins.kind == "ld" and ins.funct == FUNCT_INDEXED


async def grant_noise(dut, rng, stop):
    """Grants the VRF read ports with probability 0.7 per cycle until stop[0]."""
    while not stop[0]:
        dut.rd_gnt_en.value = int(rng.random() < 0.7)
        await RisingEdge(dut.clk)
    dut.rd_gnt_en.value = 1


async def run_index_batches(env, model, rng, pick, n_batches, per_batch=4):
    """Runs n_batches batches of per_batch instructions, each made by
    pick(rng, sew) with one element width per batch (the index users of a
    batch may share index registers, and the last index written must stay
    aligned for all of them). The index groups of the batch's indexed
    accesses are written before the batch, so the last index written for a
    group is the one every user of it sees; each batch runs to completion
    and is applied to the model."""
    for _ in range(n_batches):
        sew = rng.choice([16, 32, 64])
        prog = [pick(rng, sew) for _ in range(per_batch)]
        idx_users = [x for x in prog if x.funct == FUNCT_INDEXED]
        for x in idx_users:
            await write_index(env, model, x)
        for x in idx_users:
            x.idx = model.index_values(x.vs2, x.sew, x.vl)
        await run_program(env, model, prog)
