"""AXI4 write channel against a subordinate that waits for WVALID before it
asserts AWREADY (AMBA AXI4, Dependencies between channel handshake signals):
the testbench memory raises AWREADY only while WVALID is high or while it
already holds W beats of the burst whose address waits, and takes W beats
before their AW. Stores of every kind (unit stride at aligned and unaligned
bases, strided, indexed, segmented, SEW 8), bursts of 1 to 8 beats, back to
back, each group followed by a FENCE and read-back loads; a store answered
SLVERR on B after commit gives its BUS_ERROR response. A manager that waits
for AWREADY before it offers W hangs here, and the short hang watchdog fails
the test. Traffic and checks: OgvWrDepBase."""

import pyuvm

from env.ogv_wr_dep_base import OgvWrDepBase


@pyuvm.test()
class TestAxiAwAfterW(OgvWrDepBase):
    wr_dep = "aw_after_w"
