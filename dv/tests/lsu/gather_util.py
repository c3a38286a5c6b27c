"""Index-group set-up shared by the gather tests of the load-store unit."""

from lsu_env import FUNCT_INDEXED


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
