"""Random command mix with reductions (dv/env/ogv_mix_base.py with
REDUCTIONS set): six in ten FMA-class draws are reductions (every
function, the widening sums where legal, any destination and seed
register, so reductions overlap their sources and chain with the loads,
stores, FMAs, divides and misc operations around them; a few illegal
forms), under random back-pressure; SETTRAP enables OF, NV, DZ or all
three at random (zero in one draw of five), and the register file is
compared with the model after every trap."""

import pyuvm

from env.ogv_mix_base import OgvMixBase
from model import consts as C


@pyuvm.test()
class TestRandomMixRed(OgvMixBase):
    TRAP_ENABLES = (0, C.OF, C.NV, C.DZ, C.OF | C.NV | C.DZ)
    REDUCTIONS = True
