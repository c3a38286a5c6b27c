"""A gather that read an uncorrectable index beat and was flushed by an
older trap leaves nothing behind (load-store unit chapter, Indexed loads;
programming model, Traps and Machine checks: a FLUSHED instruction leaves no
trace). A double-bit error is injected (SAF_INJECT TARGET 2) into the first
word a unit-stride load of index values writes in the last lane (v5, beat
0). A unit-stride load whose first read beat answers SLVERR, with its read
data 150 cycles late (memory agent latency), traps LOAD_SLVERR at element 0;
a gather (VD v16) with VS2 v5 sent right behind it, so that it holds another
load slot, completes FLUSHED (the model). Precondition: the gather read its
damaged index beat before the flush, seen as one ECC_UE report to the safety
manager (at most one is allowed: the report of a read before the flush).
After CLRTRAP, v5 is loaded again with clean data and every clean access
completes as the model says: unit-stride, strided and indexed loads and
stores, one at a time and back to back, with more loads than load slots,
pairs of unit-stride loads (also after clean gathers) and more stores than
store-table entries (env/ogv_idx_ue_base.py); the register file matches the
model and the clean accesses report nothing to the safety manager."""

import pyuvm

from env.ogv_idx_ue_base import OgvIdxUeBase


@pyuvm.test()
class TestIdxUeFlushedLd(OgvIdxUeBase):
    async def body(self):
        await self.prepare()
        await self.flushed_case("flushed gather", self.g.nlanes - 1, "gather")
