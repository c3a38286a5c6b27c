"""Random command mix on a fixed seed (dv/env/ogv_mix_base.py): loads, stores,
gathers, scatters, FMAs and configuration commands under random
back-pressure; SETTRAP occasionally enables a trap (OF, NV or DZ), and the
index tables hold misaligned offsets and offsets into bus beats that answer
SLVERR or DECERR (so gathers race read errors against later misaligned
elements, and unit-stride loads of those beats trap), so seeds take traps."""

import pyuvm

from env.ogv_mix_base import OgvMixBase


@pyuvm.test()
class TestRandomMix(OgvMixBase):
    IDX_FAULTS = True
