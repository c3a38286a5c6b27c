"""The random command mix of TestRandomMix (dv/env/ogv_mix_base.py) with every
trap enable zero: SETTRAP commands are still sent, but no FP exception traps,
so the mix checks loads, stores, FMAs, chaining and back-pressure apart from
the trap rollback (TestRandomMix takes traps on some seeds). Its command
stream differs from TestRandomMix's on the same seed (the generator is seeded
with the test name)."""

import pyuvm

from env.ogv_mix_base import OgvMixBase


@pyuvm.test()
class TestRandomMixNoTrap(OgvMixBase):
    TRAP_ENABLES = (0,)
