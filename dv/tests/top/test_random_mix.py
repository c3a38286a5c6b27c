"""Random command mix on a fixed seed (dv/env/ogv_mix_base.py): loads, stores,
gathers, scatters, FMAs and configuration commands under random
back-pressure; SETTRAP enables OF, NV, DZ or all three at random (zero in one
draw of five), and the index tables hold misaligned offsets and offsets into
bus beats that answer SLVERR or DECERR (gathers race read errors against
later misaligned elements; unit-stride loads of those beats trap), so most
seeds take traps, and the register file is compared with the model after
every trap."""

import pyuvm

from env.ogv_mix_base import OgvMixBase
from model import consts as C


@pyuvm.test()
class TestRandomMix(OgvMixBase):
    TRAP_ENABLES = (0, C.OF, C.NV, C.DZ, C.OF | C.NV | C.DZ)
    IDX_FAULTS = True
