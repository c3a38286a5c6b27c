"""Random command mix on a fixed seed (dv/env/ogv_mix_base.py): loads, stores,
FMAs and configuration commands under random back-pressure; SETTRAP
occasionally enables a trap (OF, NV or DZ), so some seeds take traps."""

import pyuvm

from env.ogv_mix_base import OgvMixBase


@pyuvm.test()
class TestRandomMix(OgvMixBase):
    pass
