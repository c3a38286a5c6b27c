"""VRF ECC errors in an FP8 source beat of FDOT4, injected through SAF_INJECT.

Single bit (TARGET 1) in a chosen lane: the next word an SEW-8 load writes
in that lane (beat 0 of the loaded FP8 register) is stored with one flipped
bit; the FDOT4 that reads it (as a, vector-vector; as b, vector-scalar)
computes with the corrected word (its stored results against the reference
model), and the safety manager records ECC_CE once: fault level 1 on
``fault_level_o`` and SAF_LEVEL, SAF_SYND bit 1, SAF_FIRST (VALID, SRC 1,
the lane), SAF_CNT(1) = 1, STATUS.ECC_CE, IRQ_STATUS.FAULT and
``irq_fault_o``.

Double bit (TARGET 2), in a and in b: the FDOT4 that reads the word
completes MCHECK with cause ECC_UE (model: no flags, element 0), the
younger FDOT4 and a store behind it are FLUSHED and the store never
reaches AXI; level 2, SAF_SYND bit 2, SAF_FIRST SRC 2 with the lane,
SAF_CNT(2) = 1, STATUS.ECC_UE; after CLRTRAP the damaged word is reloaded.

Fault latency for each injection: from the cycle after the first VRF read
of the corrupted slot (the decoder sees the word in C1) to
``fault_level_o`` and ``irq_fault_o``, at most 8 cycles. Clearing the
source clears the level, SAF_FIRST.VALID and the interrupt."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_fault_mon import sig_val
from env.ogv_fp8_stim import FORMAT_PAIRS, dot_elem
from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

LIMIT = 8  # cycles, checker seeing the error to the fault outputs
NSH = 3  # shared VRF read ports (VRF chapter: store data, load merge, divide)
VA, VB, VC, VD2 = 4, 5, 6, 7


@pyuvm.test()
class TestFdot4Ecc(OgvTrapBase):
    async def fault_monitor(self, ports):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            w = self.slot_watch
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

    async def applied_monitor(self, sig):
        while True:
            await RisingEdge(self.dut.clk)
            if sig_val(sig) == 1:
                self.applied.append(self.probe.cycle)

    async def inject(self, target, lane):
        self.applied = []
        await self.reg_write(C.REG_SAF_INJECT, (lane << 8) | (target << 1) | C.INJ_ARM)

    async def check_safety(self, src, lane, label):
        level = C.FS_LEVEL[src]
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << src, f"{label}: SAF_SYND 0x{synd:x}, expected 0x{1 << src:x}")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == level and sig_val(self.dut.fault_level_o) == level,
                   f"{label}: SAF_LEVEL {lvl} / fault_level_o "
                   f"{sig_val(self.dut.fault_level_o)}, expected {level}")
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = C.SAF_FIRST_VALID | src | (lane << 8)
        self.check(first == exp, f"{label}: SAF_FIRST 0x{first:08x}, expected 0x{exp:08x}")
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        self.check(n == 1, f"{label}: SAF_CNT({src}) {n}, expected 1")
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
        self.check(lvl == 0 and sig_val(self.dut.fault_level_o) == 0
                   and not first & C.SAF_FIRST_VALID and sig_val(self.dut.irq_fault_o) == 0,
                   f"{label}: level {lvl}, SAF_FIRST 0x{first:x}, irq_fault_o "
                   f"{sig_val(self.dut.irq_fault_o)} after clearing the source")

    def check_latency(self, label):
        w, self.slot_watch = self.slot_watch, None
        if w is None or w["read"] is None or w["lvl"] is None or w["irq"] is None:
            self.fail(f"{label}: read of the corrupted word / level / interrupt not seen ({w})")
            return
        chk = w["read"] + 1
        lvl, irq = w["lvl"] - chk, w["irq"] - chk
        self.logger.info(f"FAULT LATENCY {label}: slot {w['slot']} read at {w['read']}; "
                         f"fault_level_o +{lvl}, irq_fault_o +{irq} cycles (limit {LIMIT})")
        self.perf_check(f"{label} decoder to fault_level_o", lvl, f"<= {LIMIT}", lvl <= LIMIT)
        self.perf_check(f"{label} decoder to irq_fault_o", irq, f"<= {LIMIT}", irq <= LIMIT)

    async def one_case(self, rng, k, double, side):
        """Inject into the first word of the SEW-8 load of a (side 0) or b
        (side 1), then run the FDOT4 that reads it."""
        g = self.g
        n = g.vlen // 32
        fa, fb = FORMAT_PAIRS[k % 4]
        label = (f"ECC {'double' if double else 'single'} bit in FP8 "
                 f"{'a' if side == 0 else 'b'}, F8A {fa} F8B {fb}")
        base = 0x5000 + 0x400 * k
        elems = [dot_elem(fa, fb, rng, "random") for _ in range(n)]
        for j in range(3):
            self.set_memory(base + 0x100 * j, pack([e[j] for e in elems], 32))
        lane = rng.randrange(g.nlanes)
        target_reg = VA if side == 0 else VB
        other = VB if side == 0 else VA
        await self.send([E.setvl_any(4 * n, 8, 1),
                         E.seg_load(other, base + 0x100 * (1 - side), sew=8),
                         E.setvl(n, 32, 1), E.load(VC, base + 0x200), E.fence()])
        await self.drain()
        await self.inject(C.INJ_ECC_DOUBLE if double else C.INJ_ECC_SINGLE, lane)
        # the load completes before FDOT4 reads the word from the VRF
        await self.send([E.setvl_any(4 * n, 8, 1),
                         E.seg_load(target_reg, base + 0x100 * side, sew=8),
                         E.setvl(n, 32, 1), E.fence()])
        await self.drain()
        self.check(self.applied, f"{label}: the injection was not applied by the load")
        bpr = g.vlen // (64 * g.nlanes)
        self.slot_watch = dict(slot=target_reg * bpr, level=2 if double else 1, read=None,
                               lvl=None, irq=None)
        if double:
            self.sb.model.inject_ecc_ue(target_reg, 0, lane)
        scalar = None if side == 0 else rng.getrandbits(32)
        va = 0 if scalar is not None else VA
        out = base + 0x300
        frames = [E.fdot4(VC, va, VB, fa, fb, rm=rng.randrange(5), scalar=scalar,
                          htag=0xEC0 + k)]
        if double:
            # a younger FDOT4 that does not read the damaged word (a flushed
            # reader of it may count the error again if it reads before the flush)
            frames += [E.fdot4(VD2, other, other, fb, fb, htag=0xED0 + k),  # FLUSHED
                       E.store(VC, out, htag=0xEE0 + k),               # FLUSHED
                       E.clrtrap(), E.setvl_any(4 * n, 8, 1),
                       E.seg_load(target_reg, base + 0x100 * side, sew=8),
                       E.setvl(n, 32, 1), E.load(VC, base + 0x200), E.fence()]
        else:
            frames += [E.store(VC, out), E.fence()]
        self.watch.clear()
        await self.send(frames)
        await self.drain()
        await self.cycles(10)
        if double:
            self.check_not_written(out, 4 * n, f"{label}: FLUSHED store")
        src = C.FS_ECC_UE if double else C.FS_ECC_CE
        await self.check_safety(src, lane, label)
        self.check_latency(label)
        await self.clear_and_check(src, label)

    async def body(self):
        rng = self.cfg.rng("fdot4_ecc")
        g = self.g
        self.slot_watch = None
        self.applied = []
        try:
            d = self.dut
            ports = [(d.fma_rd[i], True) for i in range(3 * g.nfma)]
            ports += [(d.sh_rd[k], False) for k in range(NSH)]
            for rd, _ in ports:
                rd.req, rd.gnt, rd.slot  # noqa: B018 (visibility)
            applied = d.vrf_inj_applied
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: the VRF read ports fma_rd / sh_rd or vrf_inj_applied of "
                      f"ogv_top are not visible ({exc})")
            return
        cocotb.start_soon(self.applied_monitor(applied))
        cocotb.start_soon(self.fault_monitor(ports))
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        k = 0
        for double in (False, True):
            for side in (0, 1):
                await self.one_case(rng, k, double, side)
                k += 1
        await self.check_vrf_now("after the FDOT4 ECC cases")
