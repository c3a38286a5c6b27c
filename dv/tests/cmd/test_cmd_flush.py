"""Trapped state: flushes with a uop held and commands queued, committed
configuration restored, FLUSHED until the first CLRTRAP (also a CLRTRAP held
at the flush), random stream in between."""

import cocotb
from cocotb.triggers import FallingEdge

from cmd_consts import CLRTRAP, CLS_CFG
from cmd_env import CmdEnv
from cmd_stim import frame

N_ROUNDS = 60


@cocotb.test()
async def cmd_flush(dut):
    env = CmdEnv(dut, seed=13)
    env.valid_prob, env.ready_prob = 0.9, 0.7
    await env.start()
    shadow = type(env.model)(env.model.vlen, env.model.beat_bits // 64)
    rng = env.rng
    for r in range(N_ROUNDS):
        if rng.random() < 0.5:
            sew = rng.choice([16, 32, 64])
            lmul = rng.choice([1, 2, 4, 8])
            vl = rng.randrange(lmul * env.model.vlen // sew + 1)
            await env.commit_vcfg(vl, sew, lmul, rng.randrange(5), rng.randrange(32))
        for _ in range(rng.randrange(1, 3 * env.qdepth)):
            beats = frame(rng, shadow)
            env.send(beats)
        if r % 3 == 0:
            env.send([CLS_CFG | (CLRTRAP << 4)])  # may end up held at the flush
        await env.flush(settle=rng.randrange(1, 8))
        for _ in range(rng.randrange(0, 6)):
            env.send(frame(rng, shadow))
        if rng.random() < 0.7:
            env.send([CLS_CFG | (CLRTRAP << 4)])
        await env.drain()
        # the shadow only biases field choice; resynchronize it to the model
        shadow.__dict__.update(
            {k: v for k, v in env.model.__dict__.items() if k != "seq"})
        for _ in range(3):
            await FallingEdge(dut.clk)
    await env.drain()
    env.finish("cmd_flush")
