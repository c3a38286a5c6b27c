"""Random command stream: every legality rule, malformed frames, configuration
commands, reductions, FDOT4, segmented and fault-only-first accesses (commit's
VL broadcast played by the environment), with random s_cmd gaps and uop
back-pressure."""

import cocotb

from cmd_consts import CLS_LOAD, CLS_STORE
from cmd_env import CmdEnv
from cmd_stim import frame

N_FRAMES = 3000
FOF_RATE = 0.05  # share of the loads drawn fault-only-first


@cocotb.test()
async def cmd_random(dut):
    env = CmdEnv(dut, seed=11)
    env.valid_prob, env.ready_prob = 0.8, 0.6
    env.fof_auto = True
    await env.start()
    # The generator biases its draw on the configuration the model will hold
    # when the frame is decoded; a shadow model follows the stream.
    shadow = type(env.model)(env.model.vlen, env.model.beat_bits // 64)
    # The command front end chapter names what the hold behind a
    # fault-only-first load keeps back (vector classes, SETVL) and what passes
    # (the other configuration commands), not frames of an unknown class:
    # none is drawn between such a load and the next held command.
    behind_fof = False
    for _ in range(N_FRAMES):
        beats = frame(env.rng, shadow, fof_rate=FOF_RATE)
        while behind_fof and beats[0] & 15 > CLS_STORE:
            beats = frame(env.rng, shadow, fof_rate=FOF_RATE)
        if shadow.vl_dependent(beats[0]):
            behind_fof = beats[0] & 15 == CLS_LOAD and (beats[0] >> 43) & 1
        shadow.decode(beats)
        env.send(beats)
    await env.drain()
    env.finish("cmd_random")
