"""An uncorrectable index beat machine-checks only its gather (load-store
unit chapter, Indexed loads: an uncorrectable lane word of an index beat
makes the load complete as MCHECK with cause ECC_UE; programming model,
Machine checks). A double-bit error is injected (SAF_INJECT TARGET 2) into
the first word a unit-stride load of index values writes in the last lane
(v8, beat 0); a gather (VD v16, VS2 v8) sent alone completes MCHECK ECC_UE,
element 0 (the model), and the safety manager counts one ECC_UE report with
that lane. After CLRTRAP, v8 and v16 are loaded again and every clean
access completes as the model says: unit-stride, strided and indexed loads
and stores, one at a time and back to back, with more loads than load
slots, pairs of loads and more stores than store-table entries
(env/ogv_idx_ue_base.py); the register file matches the model and the clean
accesses report nothing to the safety manager."""

import pyuvm

from env.ogv_idx_ue_base import OgvIdxUeBase


@pyuvm.test()
class TestIdxUeGather(OgvIdxUeBase):
    async def body(self):
        await self.prepare()
        await self.mchecked_case("machine-checked gather", self.g.nlanes - 1, "gather")
