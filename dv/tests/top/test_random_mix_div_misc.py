"""Random command mix with DIV and MISC commands (dv/env/ogv_mix_base.py with
the DIV and MISC units in the model's build): divisions, square roots, short
MISC operations and converts of every legal destination group among loads,
stores, FMAs and configuration commands under random back-pressure; every
trap enable zero, so the mix is checked apart from the trap rollback."""

import pyuvm

from env.ogv_mix_base import OgvMixBase


@pyuvm.test()
class TestRandomMixDivMisc(OgvMixBase):
    TRAP_ENABLES = (0,)

    def configure(self, cfg):
        super().configure(cfg)
        cfg.units = cfg.units | {"DIV", "MISC"}
