"""A scatter that read an uncorrectable index beat and was flushed by an
older trap leaves nothing behind (load-store unit chapter, Indexed stores;
programming model, Traps and Machine checks: a FLUSHED instruction leaves no
trace). A double-bit error is injected (SAF_INJECT TARGET 2) into the first
word a unit-stride load of index values writes in lane 0 (v5, beat 0). A
unit-stride load whose first read beat answers SLVERR, with its read data
150 cycles late (memory agent latency), traps LOAD_SLVERR at element 0; a
scatter of clean v24 with VS2 v5 sent right behind it completes FLUSHED
(the model) and writes nothing. Precondition: the scatter read its damaged
index beat before the flush, seen as its index-beat read event on the store
path before ``ctl.flush`` (bus watch) and as one ECC_UE report to the
safety manager (at most one is allowed: the report of a read before the
flush). After CLRTRAP, v5 is loaded again with clean data and every clean
access completes as the model says: unit-stride, strided and indexed loads
and stores, one at a time and back to back, with more loads than load
slots, pairs of loads and more stores than store-table entries
(env/ogv_idx_ue_base.py); the register file matches the model and the clean
accesses report nothing to the safety manager."""

import pyuvm

from env.ogv_idx_ue_base import OgvIdxUeBase


@pyuvm.test()
class TestIdxUeFlushedSt(OgvIdxUeBase):
    async def body(self):
        await self.prepare()
        await self.flushed_case("flushed scatter", 0, "scatter")
