"""An uncorrectable index beat machine-checks only its scatter (load-store
unit chapter, Indexed stores: an indexed store completes MCHECK with cause
ECC_UE on a data or index beat, and a faulted one never commits and writes
nothing; programming model, Machine checks). A double-bit error is injected
(SAF_INJECT TARGET 2) into the first word a unit-stride load of index values
writes in the last lane (v8, beat 0); a scatter of clean v24 with VS2 v8
sent alone completes MCHECK ECC_UE, element 0 (the model), nothing reaches
AW or W in its range, and the safety manager counts one ECC_UE report with
that lane. After CLRTRAP, v8 is loaded again and every clean access
completes as the model says: unit-stride, strided and indexed loads and
stores, one at a time and back to back, with more loads than load slots,
pairs of loads and more stores than store-table entries
(env/ogv_idx_ue_base.py); the register file matches the model and the clean
accesses report nothing to the safety manager."""

import pyuvm

from env.ogv_idx_ue_base import OgvIdxUeBase


@pyuvm.test()
class TestIdxUeScatter(OgvIdxUeBase):
    async def body(self):
        await self.prepare()
        await self.mchecked_case("machine-checked scatter", self.g.nlanes - 1, "scatter")
