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

Fault latency, for each of the three injections: from the cycle the
decoder sees the corrupted word to ``fault_level_o`` (at the case's level)
and to ``irq_fault_o``, at most 8 cycles (the requirement). The start is the
testbench's own: the corrupted word is beat 0 of the loaded register in the
injected lane (the first word the load writes there, as the model's injection
says), so the first granted VRF read of that slot after ``vrf_inj_applied``
(on any FMA operand port or shared port: a read request, C0 of the VRF
chapter's timing) is the read, and the decoder sees the word one cycle later
(C1). The VRF's own ECC report is not used, so a late decoder-to-report path
counts against the limit. Clearing the SAF_SYND bit (and the IRQ_STATUS bit)
clears the level, SAF_FIRST.VALID and the interrupt."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_fault_mon import sig_val
from model import consts as C
from model import encode as E

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
NSH = 3  # shared VRF read ports (VRF chapter: store data, load merge, divide)
ONE32 = 0x3F800000


@pyuvm.test()
class TestEccFault(OgvBaseTest):
    async def fault_monitor(self, ports):
        """Cycle of the first granted read of the watched slot after the
        injection was applied, and of the fault outputs at or after it."""
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            w = self.watch
            if w is None or not self.applied:
                continue
            if w["read"] is None:
                for rd, always in ports:
                    if sig_val(rd.req) == 1 and (always or sig_val(rd.gnt) == 1) \
                            and sig_val(rd.slot) == w["slot"]:
                        w["read"] = c
                        break
            if w["read"] is None:
                continue
            if w["lvl"] is None and sig_val(d.fault_level_o) >= w["level"]:
                w["lvl"] = c
            if w["irq"] is None and sig_val(d.irq_fault_o) == 1:
                w["irq"] = c

    def watch_slot(self, reg, level):
        """Start watching for the first read of beat 0 of reg (the corrupted
        word) once the armed injection has been applied."""
        bpr = self.g.vlen // (64 * self.g.nlanes)
        self.watch = dict(slot=reg * bpr, level=level, read=None, lvl=None, irq=None)

    def check_applied(self, label):
        """The armed injection was consumed by the load just completed (the
        list is kept: the read watch starts after it)."""
        self.check(self.applied, f"{label}: the injection was not applied by the load "
                                 f"(vrf_inj_applied did not pulse before the load completed)")

    async def applied_monitor(self, sig):
        while True:
            await RisingEdge(self.dut.clk)
            if sig_val(sig) == 1:
                self.applied.append(self.probe.cycle)

    async def inject(self, target, lane):
        self.applied = []
        await self.reg_write(C.REG_SAF_INJECT, (lane << 8) | (target << 1) | C.INJ_ARM)

    async def check_safety(self, src, lane, cnt, label):
        level = C.FS_LEVEL[src]
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << src, f"{label}: SAF_SYND 0x{synd:x}, expected 0x{1 << src:x}")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == level, f"{label}: SAF_LEVEL {lvl}, expected {level}")
        self.check(sig_val(self.dut.fault_level_o) == level,
                   f"{label}: fault_level_o {sig_val(self.dut.fault_level_o)}, expected {level}")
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
        self.check(sig_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")

    async def clear_and_check(self, src, label):
        await self.reg_write(C.REG_SAF_SYND, 1 << src)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * src, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        first = await self.reg_read(C.REG_SAF_FIRST)
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        st = await self.reg_read(C.REG_STATUS)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0,
                   f"{label}: level {lvl} / fault_level_o {sig_val(self.dut.fault_level_o)} "
                   f"after clearing the source, expected 0")
        self.check(not first & C.SAF_FIRST_VALID, f"{label}: SAF_FIRST 0x{first:x} still valid")
        self.check(n == 0, f"{label}: SAF_CNT({src}) {n} after a clear")
        self.check(not st & (C.STAT_ECC_CE | C.STAT_ECC_UE), f"{label}: STATUS 0x{st:x}")
        self.check(sig_val(self.dut.irq_fault_o) == 0, f"{label}: irq_fault_o still high")

    def check_latency(self, label):
        w = self.watch
        self.watch = None
        if w is None or w["read"] is None or w["lvl"] is None or w["irq"] is None:
            self.fail(f"{label}: read of the corrupted word / level / interrupt not seen ({w})")
            return
        chk = w["read"] + 1  # C1: the decoder sees the word read in C0
        lvl, irq = w["lvl"] - chk, w["irq"] - chk
        self.logger.info(f"FAULT LATENCY {label}: corrupted slot {w['slot']} read at cycle "
                         f"{w['read']}, decoded at {chk}; fault_level_o +{lvl}, "
                         f"irq_fault_o +{irq} cycles (limit {LIMIT})")
        self.perf_check(f"{label} decoder to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} decoder to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    async def body(self):
        rng = self.cfg.rng("ecc")
        g = self.g
        self.watch = None
        self.applied = []
        try:
            d = self.dut
            ports = [(d.fma_rd[i], True) for i in range(3 * g.nfma)]  # always granted
            ports += [(d.sh_rd[k], False) for k in range(NSH)]
            for rd, _ in ports:
                rd.req, rd.gnt, rd.slot  # noqa: B018 (visibility)
            self.applied_sig = d.vrf_inj_applied
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: the VRF read ports fma_rd / sh_rd or vrf_inj_applied of "
                      f"ogv_top are not visible ({exc})")
            return
        cocotb.start_soon(self.applied_monitor(self.applied_sig))
        cocotb.start_soon(self.fault_monitor(ports))
        n32 = g.vlen // 32
        self.set_memory(0x5000, b"".join(ONE32.to_bytes(4, "little") for _ in range(4 * n32)))
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0, f"level {lvl} at start")
        await self.send([E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
        # ---- single bit: corrected, level 1
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_SINGLE, lane)
        await self.send([E.load(5, 0x5000 + 4 * n32, sew=32), E.fence()])
        await self.drain()
        self.check_applied("single bit")
        self.watch_slot(5, 1)
        await self.send([E.store(5, 0x6000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_CE, lane, 1, "ECC single bit")
        self.check_latency("ECC_CE (store data read)")
        await self.clear_and_check(C.FS_ECC_CE, "ECC single bit")
        # ---- double bit on an FMA operand: MCHECK of the reading FMA, level 2
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_DOUBLE, lane)
        # the load completes before the FMA reads the word from the VRF (no chaining)
        await self.send([E.load(6, 0x5000, sew=32), E.fence()])
        await self.drain()
        self.check_applied("double bit, FMA operand")
        self.watch_slot(6, 2)
        self.sb.model.inject_ecc_ue(6, 0, lane)  # first word the load wrote in that lane
        await self.send([E.fma(C.ADD, 7, 6, 6, htag=0xEC1),
                         E.store(12, 0x6100, sew=32), E.clrtrap(),
                         E.load(6, 0x5000, sew=32), E.load(7, 0x5000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_UE, lane, 1, "ECC double bit, FMA operand")
        self.check_latency("ECC_UE (FMA operand read)")
        await self.clear_and_check(C.FS_ECC_UE, "ECC double bit, FMA operand")
        # ---- double bit in store data: MCHECK, nothing reaches memory
        lane = rng.randrange(g.nlanes)
        await self.inject(C.INJ_ECC_DOUBLE, lane)
        await self.send([E.load(10, 0x5000 + 8 * n32, sew=32), E.fence()])
        await self.drain()
        self.check_applied("double bit, store data")
        self.watch_slot(10, 2)
        self.sb.model.inject_ecc_ue(10, 0, lane)
        await self.send([E.store(10, 0x6200, sew=32, htag=0xEC2),
                         E.store(11, 0x6300, sew=32), E.clrtrap(),
                         E.load(10, 0x5000, sew=32), E.fence()])
        await self.drain()
        await self.cycles(10)
        await self.check_safety(C.FS_ECC_UE, lane, 1, "ECC double bit, store data")
        self.check_latency("ECC_UE (store data read)")
        await self.clear_and_check(C.FS_ECC_UE, "ECC double bit, store data")
