"""VRF ECC errors injected through SAF_INJECT at the top level.

Single bit (TARGET 1) in a chosen lane: the next word the load writes in that
lane is stored with one flipped bit; the store that reads it back writes the
corrected data (memory compared with the model), the safety manager records
ECC_CE: fault level 1 on ``fault_level_o`` and SAF_LEVEL, SAF_SYND bit 1,
SAF_FIRST (VALID, SRC 1, the lane), SAF_CNT(1) = 1, STATUS.ECC_CE,
IRQ_STATUS.FAULT and ``irq_fault_o`` (IRQ_EN.FAULT set).

Double bit (TARGET 2): the FMA that reads the word as an operand, and in a
second injection a store that reads it as data, complete MCHECK with cause
ECC_UE (model), younger commands are FLUSHED, the store never reaches AXI;
level 2, SAF_SYND bit 2, SAF_FIRST SRC 2 with the lane, SAF_CNT(2),
STATUS.ECC_UE.

Fault latency: cycles from the VRF's registered ECC report (``ecc_ce`` /
``ecc_ue`` valid in ogv_top; ``vrf_inj_applied`` confirms that the load
consumed the injection) to ``fault_level_o`` and to ``irq_fault_o``;
the specification's limit is 8 cycles from the checker seeing the error,
one cycle before its registered report, so each figure plus one must be at
most 8. Clearing the SAF_SYND bit (and the IRQ_STATUS bit) clears the level,
SAF_FIRST.VALID and the interrupt."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
ONE32 = 0x3F800000


def _val(sig):
    v = sig.value
    return int(v) if v.is_resolvable else -1


@pyuvm.test()
class TestEccFault(OgvBaseTest):
    async def fault_monitor(self, rep_ce, rep_ue):
        """Cycle of the first ECC report of each kind and of the outputs after it."""
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            for name, sig in (("ce", rep_ce), ("ue", rep_ue)):
                if _val(sig) == 1 and self.t_rep.get(name) is None:
                    self.t_rep[name] = c
            for name in ("ce", "ue"):
                if self.t_rep.get(name) is None:
                    continue
                want = 1 if name == "ce" else 2
                if self.t_lvl.get(name) is None and _val(d.fault_level_o) >= want:
                    self.t_lvl[name] = c
                if self.t_irq.get(name) is None and _val(d.irq_fault_o) == 1:
                    self.t_irq[name] = c

    def check_applied(self, label):
        """The armed injection was consumed by the load just completed."""
        self.check(self.applied, f"{label}: the injection was not applied by the load "
                                 f"(vrf_inj_applied did not pulse before the load completed)")
        self.applied = []

    async def applied_monitor(self, sig):
        while True:
            await RisingEdge(self.dut.clk)
            if _val(sig) == 1:
                self.applied.append(self.probe.cycle)

    def report_probe(self, name):
        try:
            return getattr(getattr(self.dut, name), "valid")
        except AttributeError:
            return None

    async def inject(self, target, lane):
        await self.reg_write(C.REG_SAF_INJECT, (lane << 8) | (target << 1) | C.INJ_ARM)

    async def check_safety(self, src, lane, cnt, label):
        level = C.FS_LEVEL[src]
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << src, f"{label}: SAF_SYND 0x{synd:x}, expected 0x{1 << src:x}")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == level, f"{label}: SAF_LEVEL {lvl}, expected {level}")
        self.check(_val(self.dut.fault_level_o) == level,
                   f"{label}: fault_level_o {_val(self.dut.fault_level_o)}, expected {level}")
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = C.SAF_FIRST_VALID | src | (lane << 8)
        self.check(first == exp, f"{label}: SAF_FIRST 0x{first:08x}, expected 0x{exp:08x}")
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        self.check(n == cnt, f"{label}: SAF_CNT({src}) {n}, expected {cnt}")
        st = await self.reg_read(C.REG_STATUS)
        bit = C.STAT_ECC_CE if src == C.FS_ECC_CE else C.STAT_ECC_UE
        self.check(st & bit, f"{label}: STATUS 0x{st:x} lacks 0x{bit:x}")
        irq = await self.reg_read(C.REG_IRQ_STATUS)
        self.check(irq & C.IRQ_FAULT, f"{label}: IRQ_STATUS 0x{irq:x} lacks FAULT")
        self.check(_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")

    async def clear_and_check(self, src, label):
        await self.reg_write(C.REG_SAF_SYND, 1 << src)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * src, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        first = await self.reg_read(C.REG_SAF_FIRST)
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        st = await self.reg_read(C.REG_STATUS)
        self.check(lvl == 0 and _val(self.dut.fault_level_o) == 0,
                   f"{label}: level {lvl} / fault_level_o {_val(self.dut.fault_level_o)} "
                   f"after clearing the source, expected 0")
        self.check(not first & C.SAF_FIRST_VALID, f"{label}: SAF_FIRST 0x{first:x} still valid")
        self.check(n == 0, f"{label}: SAF_CNT({src}) {n} after a clear")
        self.check(not st & (C.STAT_ECC_CE | C.STAT_ECC_UE), f"{label}: STATUS 0x{st:x}")
        self.check(_val(self.dut.irq_fault_o) == 0, f"{label}: irq_fault_o still high")

    def check_latency(self, name, label):
        rep, lvl, irq = self.t_rep.get(name), self.t_lvl.get(name), self.t_irq.get(name)
        if rep is None or lvl is None or irq is None:
            self.fail(f"{label}: report / level / interrupt not seen ({rep}, {lvl}, {irq})")
            return
        self.logger.info(f"FAULT LATENCY {label}: report at cycle {rep}, fault_level_o "
                         f"+{lvl - rep}, irq_fault_o +{irq - rep} cycles after the report "
                         f"(limit {LIMIT} from the checker, one cycle before the report)")
        self.perf_check(f"{label} report to fault_level_o (+1 checker stage)", lvl - rep + 1,
                        f"<= {LIMIT}", lvl - rep + 1 <= LIMIT)
        self.perf_check(f"{label} report to irq_fault_o (+1 checker stage)", irq - rep + 1,
                        f"<= {LIMIT}", irq - rep + 1 <= LIMIT)

    async def body(self):
        rng = self.cfg.rng("ecc")
        g = self.g
        self.t_rep, self.t_lvl, self.t_irq = {}, {}, {}
        rep_ce, rep_ue = self.report_probe("ecc_ce"), self.report_probe("ecc_ue")
        if rep_ce is None or rep_ue is None:
            self.fail("cannot run: the ECC report probes ecc_ce.valid / ecc_ue.valid of "
                      "ogv_top are not visible")
            return
        cocotb.start_soon(self.fault_monitor(rep_ce, rep_ue))
        self.applied = []
        try:
            cocotb.start_soon(self.applied_monitor(self.dut.vrf_inj_applied))
        except AttributeError:
            self.fail("cannot run: vrf_inj_applied of ogv_top is not visible")
            return
        n32 = g.vlen // 32
        self.set_memory(0x5000, b"".join(ONE32.to_bytes(4, "little") for _ in range(4 * n32)))
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and _val(self.dut.fault_level_o) == 0, f"level {lvl} at start")
        await self.send([E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
        # ---- single bit: corrected, level 1
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_SINGLE, lane)
        await self.send([E.load(5, 0x5000 + 4 * n32, sew=32), E.fence()])
        await self.drain()
        self.check_applied("single bit")
        await self.send([E.store(5, 0x6000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_CE, lane, 1, "ECC single bit")
        self.check_latency("ce", "ECC_CE")
        await self.clear_and_check(C.FS_ECC_CE, "ECC single bit")
        # ---- double bit on an FMA operand: MCHECK of the reading FMA, level 2
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_DOUBLE, lane)
        # the load completes before the FMA reads the word from the VRF (no chaining)
        await self.send([E.load(6, 0x5000, sew=32), E.fence()])
        await self.drain()
        self.check_applied("double bit, FMA operand")
        self.sb.model.inject_ecc_ue(6, 0, lane)  # first word the load wrote in that lane
        await self.send([E.fma(C.ADD, 7, 6, 6, htag=0xEC1),
                         E.store(12, 0x6100, sew=32), E.clrtrap(),
                         E.load(6, 0x5000, sew=32), E.load(7, 0x5000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_UE, lane, 1, "ECC double bit, FMA operand")
        self.check_latency("ue", "ECC_UE")
        await self.clear_and_check(C.FS_ECC_UE, "ECC double bit, FMA operand")
        # ---- double bit in store data: MCHECK, nothing reaches memory
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_DOUBLE, lane)
        await self.send([E.load(10, 0x5000 + 8 * n32, sew=32), E.fence()])
        await self.drain()
        self.check_applied("double bit, store data")
        self.sb.model.inject_ecc_ue(10, 0, lane)
        await self.send([E.store(10, 0x6200, sew=32, htag=0xEC2),
                         E.store(11, 0x6300, sew=32), E.clrtrap(),
                         E.load(10, 0x5000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_UE, lane, 1, "ECC double bit, store data")
        await self.clear_and_check(C.FS_ECC_UE, "ECC double bit, store data")
