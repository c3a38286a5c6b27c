"""AXI4 write channel against a subordinate that waits for the AW before it
asserts WREADY (AMBA AXI4, Dependencies between channel handshake signals):
the testbench memory raises WREADY only for a W beat whose burst's AW it
accepted in an earlier cycle. The traffic and checks of the AW-after-W test
(OgvWrDepBase): stores of every kind, bursts of 1 to 8 beats, back to back,
FENCE, read-back loads, a store answered SLVERR on B after commit."""

import pyuvm

from env.ogv_wr_dep_base import OgvWrDepBase


@pyuvm.test()
class TestAxiWAfterAw(OgvWrDepBase):
    wr_dep = "w_after_aw"
