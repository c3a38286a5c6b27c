"""SETVL edge cases: every SEW (8 included) and LMUL with AVL 0, 1, VLMAX-1,
VLMAX, VLMAX+1 and 65535, each followed by an FMA (illegal at SEW 8) and a
load whose stamped configuration and beat counts are checked; a SETVL with
SEW 0 (8 bits) after each LMUL."""

import cocotb

from cmd_consts import CLS_CFG, CLS_FMA, CLS_LOAD, FP16, FP32, FP64, LMUL_CODE, SETVL, SEW_CODE
from cmd_env import CmdEnv

# at SEW 8 the FMT field of a load is not checked (FP64's code is sent)
FMT = {8: FP64, 16: FP16, 32: FP32, 64: FP64}


@cocotb.test()
async def cmd_setvl(dut):
    env = CmdEnv(dut, seed=12)
    env.valid_prob, env.ready_prob = 1.0, 0.9
    await env.start()
    vlen = env.model.vlen
    for sew in (8, 16, 32, 64):
        for lmul in (1, 2, 4, 8):
            vlmax = lmul * vlen // sew
            for avl in sorted({0, 1, vlmax - 1, vlmax, vlmax + 1, 0xFFFF}):
                w = CLS_CFG | (SETVL << 4) | (SEW_CODE[sew] << 10) | (LMUL_CODE[lmul] << 12)
                env.send([w | (avl << 16)])
                env.send([CLS_FMA | (4 << 4) | (FMT[sew] << 28) | (7 << 25)])
                env.send([CLS_LOAD | (FMT[sew] << 28), 0x1000])
            env.send([CLS_CFG | (SETVL << 4) | (LMUL_CODE[lmul] << 12) | (5 << 16)])
    await env.drain()
    env.finish("cmd_setvl")
