"""Random command mix on a fixed seed (dv/env/ogv_mix_base.py): loads, stores,
FMAs and configuration commands under random back-pressure; SETTRAP enables
OF, NV, DZ or all three at random (zero in one draw of five), so most seeds
take traps, and the register file is compared with the model after every
trap."""

import pyuvm

from env.ogv_mix_base import OgvMixBase
from model import consts as C


@pyuvm.test()
class TestRandomMix(OgvMixBase):
    TRAP_ENABLES = (0, C.OF, C.NV, C.DZ, C.OF | C.NV | C.DZ)
