"""Scrubber: an instruction read that corrects a word queues its write-back,
so one upset is reported once (register file chapter, Scrubber,
Read-correct write-back queue).

Scrubber enabled at SCRUB_INTERVAL 0xFFFF (the walk's first read is 65,535
cycles away, so only the queue writes back): a single-bit error is planted
(VRF backdoor) in a random lane of a random slot of register R; six FMAs
read R as an operand (the first back to back, then separated by FENCE).
Expected: SAF_CNT(1) 1 (the first read reports, the later reads find the
slot pending or clean), SAF_FIRST = VALID, SRC 1, the lane, SUB 0 (an
instruction read), SCRUB_CE 0 (it counts walk reads only), the stored word
clean with the model's data within 40 cycles of the last read, every FMA
result against the model.

With the scrubber disabled (the behaviour without it): a planted error is
reported by every reading FMA (three reads, three reports) and the stored
word keeps the error."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import encode as E
from model import scrub as S


@pyuvm.test()
class TestScrubReadCorrect(OgvScrubBase):
    async def body(self):
        rng = self.cfg.rng("rdcorr")
        g = self.g
        await self.fill_registers(rng)
        n32 = g.vlen // 32
        await self.send([E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
        await self.scrub_config(True, 0xFFFF)
        reg = rng.randrange(4, 28)
        beat = rng.randrange(self.bpr())
        slot = S.slot_of(g, reg, beat)
        lane = rng.randrange(g.nlanes)
        await self.plant(slot, lane, 1, rng)
        frames = [E.fma(C.ADD, 28 + k % 4, reg, 1) for k in range(3)]
        for k in range(3):
            frames += [E.fence(), E.fma(C.MUL, 28 + k, 2, reg)]
        await self.send(frames + [E.fence()])
        await self.drain()
        await self.cycles(40)
        self.check_clean(slot, lane, "queued write-back")
        ce, ue = await self.saf_counts()
        st = await self.scrub_status()
        self.check(ce == 1, f"SAF_CNT(1) {ce} after six reads of one corrected word, expected 1")
        self.check(st["ce"] == 0, f"SCRUB_CE {st['ce']}, expected 0 (no walk read of the slot)")
        self.check(st["pos"] == 0 and st["passes"] == 0,
                   f"the walk moved (SCRUB_STATUS 0x{st['raw']:x}); the test expected the queue "
                   f"alone to write back")
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = C.SAF_FIRST_VALID | C.FS_ECC_CE | (lane << C.SAF_LANE_LSB)
        self.check(first == exp, f"SAF_FIRST 0x{first:08x}, expected 0x{exp:08x} (SUB 0)")
        # ---- disabled: every read reports, the word keeps the error
        await self.scrub_config(False)
        await self.saf_clear()
        reg2 = rng.choice([r for r in range(4, 28) if r != reg])
        slot2 = S.slot_of(g, reg2, beat)
        planted = await self.plant(slot2, lane, 1, rng)
        await self.send([E.fma(C.ADD, 28, reg2, 1), E.fence(), E.fma(C.ADD, 29, reg2, 1),
                         E.fence(), E.fma(C.ADD, 30, reg2, 1), E.fence()])
        await self.drain()
        await self.cycles(40)
        ce, _ = await self.saf_counts()
        self.check(ce == 3, f"disabled: SAF_CNT(1) {ce} after three reads, expected 3")
        got = self.stored(slot2, lane)
        self.check(got == planted, "disabled: the damaged word was rewritten")
        # leave a clean register file for the end-of-test dump
        await self.send([E.load(reg2, 0x9000), E.fence()])
        await self.drain()
