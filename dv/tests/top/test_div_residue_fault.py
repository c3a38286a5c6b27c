"""Residue check of the divide unit at the top level (divide and square root
chapter, residue check and faults and injection; registers chapter,
SAF_INJECT): a residue injection armed through SAF_INJECT (target residue,
pipe 3, block 6 divide, a lane and sub-datapath) makes the next division
whose elements iterate in that lane and half complete MCHECK with cause
RESIDUE, zero flags and element 0 (the programming model's MCHECK
response, divide and square root chapter); the safety manager records it
exactly once (SAF_SYND bit 0, SAF_LEVEL and fault_level_o 2, SAF_FIRST
with source, pipe, lane, block and sub as injected, SAF_CNT(0) = 1,
IRQ_STATUS.FAULT, irq_fault_o with IRQ_EN.FAULT set; SAF_RCNT(6) = 1 and
no other block counter; one reporting cycle at the safety manager; SAF_FIRST
read whole, reserved bits 0); clearing the source (SAF_SYND, IRQ_STATUS,
SAF_CNT(0), SAF_RCNT(6)) drops the level, SAF_FIRST.VALID and the
interrupt, and the next division completes OK with no report. An injection armed
before a division is flushed (an older FMA traps) is kept for the next
check of that half, so the division after CLRTRAP takes the machine check
instead. The destination of a machine-checked instruction is unspecified:
the test overwrites it before the register dump."""

import pyuvm

from env.ogv_residue_base import OgvResidueTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

PIPE_DIV, BLK_DIV = 3, 6
THREE32, ONE5_32, BIG32, ONE32 = 0x40400000, 0x3FC00000, 0x7F7FFFFF, 0x3F800000


@pyuvm.test()
class TestDivResidueFault(OgvResidueTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}

    async def div_mcheck(self, frames_before=()):
        """Send frames_before and one division into v4; its expected response
        becomes MCHECK RESIDUE; afterwards v4 is overwritten."""
        await self.send(list(frames_before) + [E.div(C.DIV, 4, 2, 1, htag=0x77)])
        self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
        await self.drain()
        await self.send([E.clrtrap(), E.setvl(self.vl, 32, 1), E.load(4, 0x1000)])
        await self.drain()

    async def check_fault(self, lane, sub, label):
        """One divide residue report with these fields (the base's checks and
        SAF_FIRST as a whole word), then the source cleared."""
        await self.check_safety(label, PIPE_DIV, lane, BLK_DIV, sub)
        first = await self.reg_read(C.REG_SAF_FIRST)
        exp = (C.SAF_FIRST_VALID | C.FS_RESIDUE | (PIPE_DIV << C.SAF_PIPE_LSB)
               | (lane << C.SAF_LANE_LSB) | (BLK_DIV << C.SAF_BLOCK_LSB)
               | (sub << C.SAF_SUB_LSB))
        self.check(first == exp, f"{label}: SAF_FIRST 0x{first:08x}, expected 0x{exp:08x}")
        await self.clear(BLK_DIV)

    async def body(self):
        g = self.g
        if not self.start_report_monitor():
            return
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
            await self.inject(PIPE_DIV, lane, BLK_DIV, sub)
            await self.div_mcheck()
            await self.check_fault(lane, sub, label)
            await self.send([E.div(C.DIV, 6, 2, 1), E.store(6, 0x20000 + 0x100 * lane)])
            await self.drain()
            await self.check_quiet(f"{label}: the next division")
        # an injection armed before a flushed division is consumed by the next one
        await self.inject(PIPE_DIV, 0, BLK_DIV, 0)
        await self.send([E.settrap(C.OF), E.fma(C.MUL, 5, 3, 3),  # TRAP FP (rewrites v5)
                         E.div(C.DIV, 7, 2, 1),                   # FLUSHED
                         E.clrtrap(), E.settrap(0)])
        await self.drain()
        await self.div_mcheck()
        await self.check_fault(0, 0, "after a flush")
