"""Fault-only-first hold (command front end chapter, Fault-only-first hold):
behind a legal fault-only-first load every command of a vector class and
SETVL waits until commit broadcasts the load's VL, the other configuration
commands pass; the broadcast VL stamps the
next command and enters the committed configuration; a flush ends the hold;
an illegal or FLUSHED fault-only-first load holds nothing."""

import cocotb
from cocotb.triggers import FallingEdge

from cmd_consts import (CLRTRAP, CLS_CFG, CLS_FMA, CLS_LOAD, CLS_STORE, FP32, LMUL_CODE,
                        SETVL, SEW_CODE)
from cmd_env import CmdEnv

A = 0x4000  # a legal base address
HOLD_CYCLES = 30  # the broadcast comes this long after the load is taken
# the command front end chapter: the held command is decoded in the cycle
# after the broadcast and offered from the output stage in the next one
RELEASE_MAX = 3


def vec(cls, fn, vd=0, vs1=0, vs2=0, fmt=FP32, extra=0):
    return cls | (fn << 4) | (vd << 10) | (vs1 << 15) | (vs2 << 20) | (fmt << 28) | extra


def setvl(sew, lmul, avl):
    return CLS_CFG | (SETVL << 4) | (SEW_CODE[sew] << 10) | (LMUL_CODE[lmul] << 12) | (avl << 16)


FOF = [vec(CLS_LOAD, 0, vd=2, extra=1 << 43), A]
FOF_SEG = [vec(CLS_LOAD, 0, vd=4, extra=(2 << 40) | (1 << 43)), A]  # NF 3
MACC = [vec(CLS_FMA, 4, vd=8, vs1=10, vs2=12)]
PASSING = [[CLS_CFG | (1 << 4) | (2 << 10)],  # SETRM RDN
           [CLS_CFG | (2 << 4) | (1 << 10)],  # SETTRAP NX
           [CLS_CFG | (5 << 4)],  # GETFLAGS
           [CLS_CFG | (4 << 4)],  # FENCE
           [CLS_CFG | (6 << 4)],  # CLRFLAGS
           [CLS_CFG | (CLRTRAP << 4)]]  # CLRTRAP, no-op when not trapped


async def wait_received(env, n, limit=400):
    for _ in range(limit):
        if env.received >= n:
            return True
        await FallingEdge(env.dut.clk)
    return False


async def held_case(env, name, behind, vl, passing=(), load=FOF):
    """A fault-only-first load, the commands that pass, then the held one."""
    errs = []
    first = len(env.sent)
    env.send(load)
    for p in passing:
        env.send(p)
    held = len(env.sent)
    env.send(behind)
    if not await wait_received(env, held):
        errs.append(f"{name}: the load and the {len(passing)} passing commands did not arrive")
    for _ in range(HOLD_CYCLES):
        await FallingEdge(env.dut.clk)
    if env.received != held:
        errs.append(f"{name}: {env.received - held} held command(s) passed before the "
                    f"broadcast (uop {held})")
    await env.broadcast_fof(vl)
    pulse = env.fof_cycles[-1]
    if not await wait_received(env, held + 1, limit=20):
        errs.append(f"{name}: the held command did not follow the broadcast")
    else:
        delay = env.uop_cycles[held] - pulse
        env.dut._log.info("%s: load uop %d, released %d cycles after the broadcast",
                          name, first, delay)
        if delay > RELEASE_MAX:
            errs.append(f"{name}: released {delay} cycles after the broadcast")
    return errs


async def not_held_case(env, name, load, behind):
    """The command behind load passes without any broadcast."""
    env.send(load)
    env.send(behind)
    target = len(env.sent)
    if not await wait_received(env, target, limit=200):
        return [f"{name}: the command behind it was held"]
    return []


@cocotb.test()
async def cmd_fof(dut):
    env = CmdEnv(dut, seed=17)
    await env.start()
    vlmax = 2 * env.model.vlen // 32
    errs = []
    env.send([setvl(32, 2, vlmax)])
    errs += await held_case(env, "FMA behind", MACC, 5, PASSING)
    errs += await held_case(env, "SETVL behind", [setvl(32, 2, 3)], 3)
    errs += await held_case(env, "store behind", [vec(CLS_STORE, 0, vd=8), A], 2)
    errs += await held_case(env, "illegal FMA behind", [vec(CLS_FMA, 4, vd=9)], 2)
    errs += await held_case(env, "load behind, VL not trimmed", [vec(CLS_LOAD, 0, vd=8), A], 2)
    errs += await held_case(env, "segmented load, reduction behind",
                            [vec(CLS_FMA, 12, vd=3, vs1=5, vs2=6)], 1, PASSING[:2], FOF_SEG)
    errs += await held_case(env, "VL 0 broadcast", MACC, 0)
    env.send([setvl(32, 1, 7)])
    errs += await held_case(env, "LMUL 1", MACC, 6)
    # an illegal fault-only-first load (strided) and a segmented one too large
    errs += await not_held_case(env, "illegal FOF strided",
                                [vec(CLS_LOAD, 1, vd=2, extra=1 << 43), A, 8], MACC)
    errs += await not_held_case(env, "illegal FOF NF 8 x LMUL 1 from v30",
                                [vec(CLS_LOAD, 0, vd=30, extra=(7 << 40) | (1 << 43)), A],
                                MACC)
    # a flush ends the hold: the held command completes FLUSHED, a CLRTRAP
    # ends flushing, and the command after it runs on the committed
    # configuration, which took the VL of the last broadcast
    env.send(FOF)
    env.send(MACC)
    if not await wait_received(env, len(env.sent) - 1):
        errs.append("flush case: the load did not arrive")
    for _ in range(10):
        await FallingEdge(dut.clk)
    await env.flush(settle=2)
    env.send([CLS_CFG | (CLRTRAP << 4)])
    env.send(MACC)
    await env.drain()
    # a fault-only-first load held in the output stage at a flush becomes
    # FLUSHED and holds nothing
    env.send(FOF)
    await env.flush(settle=4)
    env.send(MACC)
    env.send([CLS_CFG | (CLRTRAP << 4)])
    env.send(MACC)
    await env.drain()
    for e in errs:
        dut._log.error(e)
    env.finish("cmd_fof")
    assert not errs, f"{len(errs)} hold errors"
