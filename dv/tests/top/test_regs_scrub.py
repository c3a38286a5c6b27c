"""Scrubber registers through AXI4-Lite (register chapter, Register map and
Scrubber; register file chapter, Scrubber):

- reset values: SCRUB_CTRL 0, SCRUB_INTERVAL 0x100, SCRUB_STATUS, SCRUB_CE,
  SCRUB_UE, SCRUB_UE_SLOT 0;
- read-back of the shadow set: SCRUB_CTRL bit 0 only, SCRUB_INTERVAL bits
  15:0 only (reserved bits read 0), the values written, before and after an
  apply; writes to the read-only status registers are ignored;
- shadowing: with EN written and no SHADOW_APPLY the walk does not move
  (POS stays 0 over more than an interval); after the apply it moves;
- SCRUB_STATUS.POS is the next slot: with the scrubber disabled again it
  holds its value, and the scrub watch's last scrub read is slot POS - 1;
  enabling again continues at POS (the next scrub read is slot POS);
- interval: at SCRUB_INTERVAL 40 the walk reads one slot every 40 cycles
  (spacing of the scrub reads of an idle unit, from the scrub watch), at 0,
  1 and 15 every 16 cycles (values below the shortest interval act as 16);
- PASSES counts completed passes: after the read of slot NSLOT - 1 POS is 0
  and PASSES has grown by one;
- an apply requested while commands are in flight stays pending until the
  unit is idle (STATUS.SHADOW_PEND), and the walk starts only then."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import encode as E
from model import scrub as S


@pyuvm.test()
class TestRegsScrub(OgvScrubBase):
    async def spacing(self, label):
        """Median spacing of the next 8 scrub reads of the idle unit."""
        t = self.swatch.cycle
        await self.cycles(12 * 80)
        rd = [c for c, _ in self.swatch.scrub_reads if c > t][:9]
        if not self.check(len(rd) >= 9, f"{label}: {len(rd)} scrub reads seen, expected 9"):
            return None
        gaps = sorted(b - a for a, b in zip(rd, rd[1:]))
        return gaps[len(gaps) // 2]

    async def body(self):
        g = self.g
        # ---- reset values
        exp = {S.REG_SCRUB_CTRL: 0, S.REG_SCRUB_INTERVAL: S.IVL_RESET, S.REG_SCRUB_STATUS: 0,
               S.REG_SCRUB_CE: 0, S.REG_SCRUB_UE: 0, S.REG_SCRUB_UE_SLOT: 0}
        for a, v in exp.items():
            got = await self.reg_read(a)
            self.check(got == v, f"reset value of 0x{a:03x}: 0x{got:08x}, expected 0x{v:08x}")
        # ---- read-back, reserved bits, read-only registers
        await self.reg_write(S.REG_SCRUB_CTRL, 0xFFFFFFFF)
        await self.reg_write(S.REG_SCRUB_INTERVAL, 0xABCD1234)
        for a in (S.REG_SCRUB_STATUS, S.REG_SCRUB_CE, S.REG_SCRUB_UE, S.REG_SCRUB_UE_SLOT):
            await self.reg_write(a, 0x5A5A5A5A)
        got = await self.reg_read(S.REG_SCRUB_CTRL)
        self.check(got == 1, f"SCRUB_CTRL after writing all ones reads 0x{got:x}, expected 1")
        got = await self.reg_read(S.REG_SCRUB_INTERVAL)
        self.check(got == 0x1234, f"SCRUB_INTERVAL reads 0x{got:x}, expected 0x1234")
        # shadowed: no apply, so the walk must not move
        await self.cycles(3 * S.IVL_RESET)
        st = await self.scrub_status()
        self.check(st["raw"] == 0 and st["ce"] == 0 and st["ue"] == 0 and st["ue_raw"] == 0,
                   f"status after writes to it and without an apply: {st}, expected all 0")
        self.check(not self.swatch.scrub_reads, f"scrub reads without an applied enable: "
                                                f"{self.swatch.scrub_reads[:4]}")
        # ---- interval 40, applied
        await self.reg_write(S.REG_SCRUB_INTERVAL, 40)
        await self.shadow_apply()
        got = await self.reg_read(S.REG_SCRUB_INTERVAL)
        self.check(got == 40, f"SCRUB_INTERVAL after the apply reads {got}, expected 40")
        sp = await self.spacing("interval 40")
        self.check(sp == 40, f"scrub read spacing at SCRUB_INTERVAL 40: {sp}, expected 40")
        for cyc in (0, 1, 15):
            await self.scrub_config(True, cyc)
            sp = await self.spacing(f"interval {cyc}")
            self.check(sp == S.MIN_INTERVAL, f"scrub read spacing at SCRUB_INTERVAL {cyc}: "
                                             f"{sp}, expected {S.MIN_INTERVAL}")
        # ---- disable: POS holds, it names the next slot
        await self.scrub_config(False)
        await self.cycles(40)
        st = await self.scrub_status()
        last = self.swatch.scrub_reads[-1][1] if self.swatch.scrub_reads else None
        self.check(last is not None and st["pos"] == (last + 1) % self.nslot,
                   f"disabled: SCRUB_STATUS.POS {st['pos']}, last scrub read slot {last}: "
                   f"expected POS = last + 1")
        n = len(self.swatch.scrub_reads)
        await self.cycles(200)
        st2 = await self.scrub_status()
        self.check(st2["raw"] == st["raw"] and len(self.swatch.scrub_reads) == n,
                   f"disabled: SCRUB_STATUS 0x{st['raw']:x} -> 0x{st2['raw']:x}, "
                   f"{len(self.swatch.scrub_reads) - n} scrub reads: expected no change")
        # ---- enable again: continues at POS
        await self.scrub_config(True, 16)
        await self.cycles(64)
        nxt = self.swatch.scrub_reads[n][1] if len(self.swatch.scrub_reads) > n else None
        self.check(nxt == st["pos"], f"enabled again: first scrub read slot {nxt}, expected "
                                     f"POS {st['pos']}")
        # ---- PASSES: wait for the wrap
        st = await self.scrub_status()
        p0 = st["passes"]
        st = await self.wait_passes(p0 + 1, 3 * S.pass_bound(g, 16), "pass count")
        wraps = [c for c, s in self.swatch.scrub_reads if s == self.nslot - 1]
        self.check(bool(wraps), f"no scrub read of slot {self.nslot - 1} seen")
        self.check(st["pos"] < 16, f"after the wrap SCRUB_STATUS.POS {st['pos']}: expected a "
                                   f"slot near 0 (the walk restarted at 0)")
        zero = [c for c, s in self.swatch.scrub_reads if s == 0 and wraps and c > wraps[0]]
        self.check(bool(zero), "after the read of the last slot the walk did not read slot 0")
        # ---- apply pending while busy
        await self.scrub_config(False)
        st0 = await self.scrub_status()
        n32 = g.vlen // 32
        self.env.mem.rd.latency = 400
        await self.send([E.setvl(n32, 32, 1), E.load(3, 0x4000)])
        await self.cycles(30)
        await self.reg_write(S.REG_SCRUB_CTRL, S.SCRUB_EN)
        await self.reg_write(C.REG_CTRL, C.CTRL_SHADOW_APPLY)
        stat = await self.reg_read(C.REG_STATUS)
        self.check(stat & C.STAT_SHADOW_PEND, f"apply with a load in flight: STATUS 0x{stat:x} "
                                              f"lacks SHADOW_PEND")
        k = len(self.swatch.scrub_reads)
        await self.cycles(100)
        self.check(len(self.swatch.scrub_reads) == k,
                   "scrub reads started before the pending apply took effect")
        await self.drain()
        self.env.mem.rd.latency = self.cfg.rd_latency
        for _ in range(50):
            if not await self.reg_read(C.REG_STATUS) & C.STAT_SHADOW_PEND:
                break
        await self.cycles(64)
        self.check(len(self.swatch.scrub_reads) > k, "no scrub read after the pending apply")
        st1 = await self.scrub_status()
        self.check(st1["pos"] != st0["pos"], "the walk did not move after the pending apply")
        await self.scrub_config(False)
