"""Latency of the DIV class, measured per format and operation (DIV, SQRT) on
normal operands (every element iterates), no back-pressure:

- single: one single-beat instruction (VL = one beat of elements) after an
  idle drain, cycles from the handshake of its command beat on s_cmd to its
  response on m_rsp (printed; the specification gives no figure for it);
- chain: 16 dependent single-beat instructions (each divides, or takes the
  root of, the previous result), cycles per link in the steady state (the
  response spacing from link 4 to link 15).

The divide and square root chapter gives the lane core's latency L per
format and operation (FP64 32 / 29, FP32 18 / 14, FP16 11 / 8, BF16 10 / 6
for division / square root) and the unit's: a beat takes L + 7 cycles with
one pass (FP64, FP32) and 2 L + 9 with two (FP16, BF16), and an instruction
of n beats 1 + n (L + 7) + 1 cycles from the cycle its uop is at the head of
an idle unit to its completion report. In a dependent chain of single-beat
instructions the next uop reaches the head of the queue at the latest the
cycle after the completion report (the report pops the entry), so a link
takes at most 1 + (L + 7) + 1 + 1 = L + 10 cycles with one pass and
2 L + 12 with two: the test checks the link figure against that (both
configurations), and that no link is shorter than the lane latency of its
passes, which would mean a result that did not come out of the recurrence."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

LANE_L = {(C.FP64, C.DIV): 32, (C.FP64, C.SQRT): 29, (C.FP32, C.DIV): 18,
          (C.FP32, C.SQRT): 14, (C.FP16, C.DIV): 11, (C.FP16, C.SQRT): 8,
          (C.BF16, C.DIV): 10, (C.BF16, C.SQRT): 6}
PASSES = {C.FP64: 1, C.FP32: 1, C.FP16: 2, C.BF16: 2}
# normal operands: the dividend near 3, the divisor near 1.5 (quotients stay
# normal over the chain), radicands near 3 (roots converge to 1)
THREE = {C.FP64: 0x4008000000000000, C.FP32: 0x40400000, C.FP16: 0x4200, C.BF16: 0x4040}
ONE5 = {C.FP64: 0x3FF8000000000000, C.FP32: 0x3FC00000, C.FP16: 0x3E00, C.BF16: 0x3FC0}
LINKS = 16


@pyuvm.test()
class TestPerfDivLatency(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.units = cfg.units | {"DIV"}

    async def measure(self, fmt, funct):
        rng = self.cfg.rng("perf_div")
        sew = C.FMT_WIDTH[fmt]
        vl = self.g.beat_bytes * 8 // sew
        x = [THREE[fmt] + rng.randrange(64) for _ in range(vl)]
        y = [ONE5[fmt] + rng.randrange(64) for _ in range(vl)]
        self.set_memory(0x1000, pack(x, sew))
        self.set_memory(0x2000, pack(y, sew))
        await self.send([E.setvl(vl, sew, 1), E.load(1, 0x1000, sew=sew),
                         E.load(8, 0x2000, sew=sew)])
        await self.drain()
        self.probe.clear()
        await self.send([E.div(funct, 2, 8, 1, fmt=fmt)])
        await self.drain()
        cmd, rsp = self.probe.cmd_cycles, self.probe.rsp_cycles
        single = None
        if self.check(len(cmd) == 1 and len(rsp) == 1,
                      f"single: {len(cmd)} command beats, {len(rsp)} responses"):
            single = rsp[0] - cmd[0]
        self.probe.clear()
        await self.send([E.div(funct, 1, 8, 1, fmt=fmt) for _ in range(LINKS)])
        await self.drain()
        rsp = self.probe.rsp_cycles
        per_link = None
        if self.check(len(rsp) == LINKS, f"chain: {len(rsp)} responses for {LINKS} links"):
            first = LINKS // 4
            per_link = (rsp[-1] - rsp[first]) / (LINKS - 1 - first)
        return single, per_link

    async def body(self):
        for fmt in (C.FP64, C.FP32, C.FP16, C.BF16):
            for funct in (C.DIV, C.SQRT):
                single, per_link = await self.measure(fmt, funct)
                name = f"{C.FMT_NAMES[fmt]}_{'div' if funct == C.DIV else 'sqrt'}"
                lane = LANE_L[(fmt, funct)]
                floor = lane * PASSES[fmt]
                link = lane + 10 if PASSES[fmt] == 1 else 2 * lane + 12
                if single is not None:
                    self.perf.append((f"{name}_single_cycles", single, "none", True))
                    self.check(single >= floor, f"{name} single {single} below the lane "
                                                f"latency {floor} of its passes")
                if per_link is not None:
                    self.perf_check(f"{name}_chain_cycles_per_link", per_link,
                                    f"<= {link} (divide unit latency)", per_link <= link)
                    self.check(per_link >= floor, f"{name} link {per_link} below the lane "
                                                  f"latency {floor} of its passes")
