"""Residue check of the divide unit at the top level (divide and square root
chapter, residue check and faults and injection; registers chapter,
SAF_INJECT): a residue injection armed through SAF_INJECT (target residue,
pipe 3, block 6 divide, a lane and sub-datapath) makes the next division
whose elements iterate in that lane and half complete MCHECK with cause
RESIDUE, zero flags and element 0 (the programming model's MCHECK
response, divide and square root chapter); the safety manager records it
exactly once (SAF_SYND bit 0, SAF_LEVEL and fault_level_o 2, SAF_FIRST
with source, pipe, lane, block and sub as injected, SAF_CNT(0) = 1,
IRQ_STATUS.FAULT, irq_fault_o with IRQ_EN.FAULT set); clearing the source
drops the level, and the next division completes OK. An injection armed
before a division is flushed (an older FMA traps) is kept for the next
check of that half, so the division after CLRTRAP takes the machine check
instead. The destination of a machine-checked instruction is unspecified:
the test overwrites it before the register dump."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

PIPE_DIV, BLK_DIV = 3, 6
THREE32, ONE5_32, BIG32, ONE32 = 0x40400000, 0x3FC00000, 0x7F7FFFFF, 0x3F800000


def _val(sig):
    v = sig.value
    return int(v) if v.is_resolvable else -1


@pyuvm.test()
class TestDivResidueFault(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def inject(self, lane, sub):
        await self.reg_write(C.REG_SAF_INJECT,
                             C.INJ_ARM | (C.INJ_RESIDUE << 1) | (PIPE_DIV << 4) | (lane << 8)
                             | (BLK_DIV << 12) | (sub << 16))

    async def div_mcheck(self, frames_before=()):
        """Send frames_before and one division into v4; its expected response
        becomes MCHECK RESIDUE; afterwards v4 is overwritten."""
        await self.send(list(frames_before) + [E.div(C.DIV, 4, 2, 1, htag=0x77)])
        self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
        await self.drain()
        await self.send([E.clrtrap(), E.setvl(self.vl, 32, 1), E.load(4, 0x1000)])
        await self.drain()

    async def check_fault(self, lane, sub, label):
        src = C.FS_RESIDUE
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(synd == 1 << src, f"{label}: SAF_SYND 0x{synd:x}, expected 0x1")
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 2 and _val(self.dut.fault_level_o) == 2,
                   f"{label}: SAF_LEVEL {lvl}, fault_level_o {_val(self.dut.fault_level_o)}, "
                   f"expected 2")
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = (C.SAF_FIRST_VALID | src | (PIPE_DIV << 4) | (lane << 8) | (BLK_DIV << 12)
               | (sub << 16))
        self.check(first == exp, f"{label}: SAF_FIRST 0x{first:08x}, expected 0x{exp:08x}")
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        self.check(n == 1, f"{label}: SAF_CNT(0) {n}, expected 1 (reported exactly once)")
        irq = await self.reg_read(C.REG_IRQ_STATUS)
        self.check(irq & C.IRQ_FAULT, f"{label}: IRQ_STATUS 0x{irq:x} lacks FAULT")
        self.check(_val(self.dut.irq_fault_o) == 1, f"{label}: irq_fault_o low")
        await self.reg_write(C.REG_SAF_SYND, 1 << src)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * src, 0)
        await self.cycles(4)
        lvl = await self.reg_read(C.REG_SAF_LEVEL)
        self.check(lvl == 0 and _val(self.dut.fault_level_o) == 0,
                   f"{label}: level {lvl} after clearing the source, expected 0")

    async def body(self):
        g = self.g
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        self.vl = g.vlen // 32
        rng = self.cfg.rng("div_residue")
        self.set_memory(0x1000, pack([THREE32 + rng.randrange(256) for _ in range(self.vl)], 32))
        self.set_memory(0x1100, pack([ONE5_32 + rng.randrange(256) for _ in range(self.vl)], 32))
        a = [ONE32] * self.vl
        a[0] = BIG32
        self.set_memory(0x1200, pack(a, 32))
        await self.send([E.setvl(self.vl, 32, 1), E.load(1, 0x1000), E.load(2, 0x1100),
                         E.load(3, 0x1200), E.fma(C.MUL, 5, 3, 3)])
        await self.drain()
        for lane, sub in [(0, 0), (0, 1), (g.nlanes - 1, 1), (g.nlanes // 2, 0)]:
            label = f"lane {lane} sub {sub}"
            await self.inject(lane, sub)
            await self.div_mcheck()
            await self.check_fault(lane, sub, label)
            await self.send([E.div(C.DIV, 6, 2, 1), E.store(6, 0x20000 + 0x100 * lane)])
            await self.drain()
        # an injection armed before a flushed division is consumed by the next one
        await self.inject(0, 0)
        await self.send([E.settrap(C.OF), E.fma(C.MUL, 5, 3, 3),  # TRAP FP (rewrites v5)
                         E.div(C.DIV, 7, 2, 1),                   # FLUSHED
                         E.clrtrap(), E.settrap(0)])
        await self.drain()
        await self.div_mcheck()
        await self.check_fault(0, 0, "after a flush")
