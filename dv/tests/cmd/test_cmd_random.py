"""Random command stream: every legality rule, malformed frames, configuration
commands, with random s_cmd gaps and uop back-pressure."""

import cocotb

from cmd_env import CmdEnv
from cmd_stim import frame

N_FRAMES = 3000


@cocotb.test()
async def cmd_random(dut):
    env = CmdEnv(dut, seed=11)
    env.valid_prob, env.ready_prob = 0.8, 0.6
    await env.start()
    # The generator biases its draw on the configuration the model will hold
    # when the frame is decoded; a shadow model follows the stream.
    shadow = type(env.model)(env.model.vlen, env.model.beat_bits // 64)
    for _ in range(N_FRAMES):
        beats = frame(env.rng, shadow)
        shadow.decode(beats)
        env.send(beats)
    await env.drain()
    env.finish("cmd_random")
