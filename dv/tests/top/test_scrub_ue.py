"""Scrubber: a planted double-bit error is reported with its slot and left in
place (register file chapter, Scrubber, Reporting: one report and one count
per pass, the scrubber machine-checks no instruction).

Every register is loaded with random data; a double-bit error (two random
bits of the 72-bit stored word) is planted through the VRF backdoor in a
random lane of a random slot, and the scrubber is enabled at the shortest
interval while FMA commands that neither read nor write that register run
(every response OK, against the model). After the first pass: SCRUB_UE 1,
SCRUB_UE_SLOT = the slot with VALID, SCRUB_CE 0, SAF_CNT(2) 1, SAF_SYND
bit 2, SAF_LEVEL 2 and ``fault_level_o`` 2, SAF_FIRST = VALID, SRC 2, the
lane, SUB 1; the stored word is still the planted one (backdoor). After a
second pass: SCRUB_UE 2, SAF_CNT(2) 2, the word unchanged. A second
double-bit error in a higher slot: SCRUB_UE_SLOT names the slot of the last
uncorrectable walk read (of the two, from the scrub watch, with the walk
stopped), SCRUB_UE one count per walk read of either slot. Finally an FMA that reads the
damaged register completes MCHECK with cause ECC_UE (model: inject_ecc_ue),
a CLRTRAP and a load rewrite the register, and the next pass reports nothing
new for that slot."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from env.ogv_fault_mon import sig_val
from model import consts as C
from model import encode as E
from model import scrub as S


@pyuvm.test()
class TestScrubUe(OgvScrubBase):
    async def traffic(self, avoid, n=40):
        """FMA commands on registers other than avoid (FP64, LMUL 1)."""
        regs = [r for r in range(32) if r not in avoid]
        frames = [E.setvl(8 * self.g.vlen // 64 // 8, 64, 1)]
        rng = self.cfg.rng("ue_traffic")
        for _ in range(n):
            vd, a, b = rng.sample(regs, 3)
            frames.append(E.fma(rng.choice((C.ADD, C.MUL, C.SUB)), vd, a, b, fmt=C.FP64))
        await self.send(frames)

    async def body(self):
        rng = self.cfg.rng("scrubue")
        g = self.g
        await self.fill_registers(rng)
        slot = rng.randrange(self.nslot - 8)
        lane = rng.randrange(g.nlanes)
        reg, beat = self.reg_of_slot(slot)
        planted = await self.plant(slot, lane, 2, rng)
        self.sb.model.inject_ecc_ue(reg, beat, lane)
        await self.scrub_config(True, 0)
        await self.traffic({reg})
        await self.drain()
        await self.wait_passes(1, 4 * S.pass_bound(g, 0), "first pass")
        await self.cycles(16)
        # one report and one count per walk read of the slot (scrub watch): the
        # walk may have reached the slot again while the registers are read
        n0 = len(self.swatch.reads_of(slot))
        st = await self.scrub_status()
        ce, ue = await self.saf_counts()
        n1 = len(self.swatch.reads_of(slot))
        self.check(n0 >= 1 and n0 <= st["ue"] <= n1 and n0 <= ue <= n1,
                   f"first pass: SCRUB_UE {st['ue']}, SAF_CNT(2) {ue}: expected one per walk "
                   f"read of the slot ({n0} .. {n1})")
        self.check(st["ce"] == 0 and ce == 0, f"first pass: SCRUB_CE {st['ce']}, SAF_CNT(1) "
                                              f"{ce}: expected 0")
        exp_slot = slot | S.UE_VALID
        self.check(st["ue_raw"] == exp_slot, f"SCRUB_UE_SLOT 0x{st['ue_raw']:08x}, expected "
                                             f"0x{exp_slot:08x}")
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = C.SAF_FIRST_VALID | C.FS_ECC_UE | (lane << C.SAF_LANE_LSB) | S.SAF_FIRST_SUB
        self.check(first == exp, f"SAF_FIRST 0x{first:08x}, expected 0x{exp:08x}")
        synd = await self.reg_read(C.REG_SAF_SYND)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(synd == 1 << C.FS_ECC_UE and lvl == 2 and sig_val(self.dut.fault_level_o) == 2,
                   f"SAF_SYND 0x{synd:x}, SAF_LEVEL {lvl}, fault_level_o "
                   f"{sig_val(self.dut.fault_level_o)}: expected 0x4, 2, 2")
        got = self.stored(slot, lane)
        self.check(got == planted, f"after the first pass the damaged word reads 0x"
                                   f"{got if got is not None else 0:018x}, expected it left in "
                                   f"place (0x{planted:018x})")
        # second pass: found again, counted again
        await self.wait_passes(st["passes"] + 1, 4 * S.pass_bound(g, 0), "second pass")
        await self.cycles(16)
        n0 = len(self.swatch.reads_of(slot))
        st = await self.scrub_status()
        ce, ue = await self.saf_counts()
        n1 = len(self.swatch.reads_of(slot))
        self.check(n0 >= 2 and n0 <= st["ue"] <= n1 and n0 <= ue <= n1,
                   f"second pass: SCRUB_UE {st['ue']}, SAF_CNT(2) {ue}: expected one per walk "
                   f"read of the slot ({n0} .. {n1}, at least 2)")
        got = self.stored(slot, lane)
        self.check(got == planted, "after the second pass the damaged word changed")
        # a second damaged word in a higher slot: the last UE slot follows the walk
        slot2 = rng.randrange(slot + 1, self.nslot)
        lane2 = rng.randrange(g.nlanes)
        reg2, beat2 = self.reg_of_slot(slot2)
        await self.plant(slot2, lane2, 2, rng)
        self.sb.model.inject_ecc_ue(reg2, beat2, lane2)
        t2 = self.swatch.cycle
        p = st["passes"]
        await self.wait_passes(p + 2, 6 * S.pass_bound(g, 0), "pass with two damaged words")
        # stop the walk, so the last walk read is known
        await self.scrub_config(False)
        await self.cycles(16)
        st = await self.scrub_status()
        last = [sl for c, sl in self.swatch.scrub_reads
                if sl == slot or (sl == slot2 and c >= t2)][-1:]
        exp = (last[0] if last else -1) | S.UE_VALID
        self.check(st["ue_raw"] == exp,
                   f"two damaged words: SCRUB_UE_SLOT 0x{st['ue_raw']:08x}, expected the slot of "
                   f"the last walk read of the two (0x{exp:08x})")
        self.check(bool(self.swatch.reads_of(slot2, t2)),
                   "the second damaged slot was never read by the walk")
        n = len(self.swatch.reads_of(slot)) + len(self.swatch.reads_of(slot2, t2))
        self.check(st["ue"] == n, f"two damaged words: SCRUB_UE {st['ue']}, expected {n} "
                                  f"(one per walk read of either slot)")
        # an instruction that reads the damaged register is machine-checked
        n32 = g.vlen // 32
        await self.send([E.setvl(n32, 32, 1), E.fma(C.ADD, 31 if reg != 31 else 30, reg, reg),
                         E.clrtrap(), E.load(reg, 0x9000), E.load(reg2, 0x9000),
                         E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
        st0 = await self.scrub_status()
        await self.scrub_config(True, 0)
        await self.wait_passes(st0["passes"] + 1, 4 * S.pass_bound(g, 0), "after the rewrite")
        await self.cycles(16)
        st1 = await self.scrub_status()
        self.check(st1["ue"] == st0["ue"], f"after the rewrite: SCRUB_UE {st0['ue']} -> "
                                           f"{st1['ue']}, expected unchanged")
        for s, ln in ((slot, lane), (slot2, lane2)):
            self.check_clean(s, ln, "after the rewrite")
        await self.scrub_config(False)
