"""Residue injection into an overlapped DIV-class stream (divide and square
root chapter, residue check and faults and injection; registers chapter,
SAF_INJECT; the programming model's machine checks).

SAF_INJECT (target residue, pipe 3, block 6 divide, a lane and sub-datapath)
arms the next check of that lane and half. Three LMUL-8 instructions then
run back to back: DIV v0 = v16 / v8, SQRT v0 = sqrt(v24), RDIV v0 = v8 / v24.
In the first one, the elements of the injected lane and half take the early
exit (a zero, infinity or NaN dividend: not checked) up to a chosen beat,
from which they iterate; every other element iterates. The first checked
element of that lane and half is thus in the first instruction's first beat
(the next beat prepared while it iterates), a middle beat (the previous
beat written while it iterates), its last beat (the next instruction's
first beat prepared while it iterates), or, when none of the first
instruction's elements there iterate, the second instruction's first beat.
That instruction completes MCHECK RESIDUE (zero flags, element 0), the
younger ones FLUSHED with their destination restored, the older one OK; the
safety manager records exactly one report with the injected fields (SAF_SYND,
SAF_LEVEL and fault_level_o, SAF_FIRST, SAF_CNT(0) = 1, SAF_RCNT(6) = 1 and
no other block counter, one reporting cycle, IRQ_STATUS.FAULT and
irq_fault_o). After the source is cleared the same stream without an
injection completes OK with no report. The machine-checked destination is
overwritten by a load before the register dump."""

import pyuvm

from env.ogv_div_stim import ELEM_W, elems_per_beat, group_bytes, lane_half, normal_value, \
    special_value
from env.ogv_residue_base import OgvResidueTest
from env.ogv_stim import pack, rand_elems
from model import consts as C
from model import encode as E

PIPE_DIV, BLK_DIV = 3, 6
FMTS = (C.FP32, C.FP64, C.FP16, C.BF16)
SRC_A, SRC_B1, SRC_B2, FILL = 0x4000, 0x5000, 0x6000, 0x7000
# where the first checked element of the injected lane and half is
KINDS = ("first", "middle", "last", "next")


@pyuvm.test()
class TestDivStreamResidue(OgvResidueTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.cmd_gap = 0.0

    def operands(self, fmt, lane, half, first_iter):
        """Groups a (v8), b1 (v16), b2 (v24): b1's elements in (lane, half)
        early-exit before beat first_iter; everything else iterates."""
        g, rng = self.g, self.rng
        epb = elems_per_beat(g, fmt)
        beats = 8 * g.vreg_bytes // g.beat_bytes
        n = beats * epb
        a = [normal_value(fmt, rng, positive=True) for _ in range(n)]
        b1 = [normal_value(fmt, rng, positive=True) for _ in range(n)]
        b2 = [normal_value(fmt, rng, positive=True) for _ in range(n)]
        for i in range(n):
            if i // epb < first_iter and lane_half(fmt, i % epb) == (lane, half):
                b1[i] = special_value(fmt, rng)
        for addr, vals in ((SRC_A, a), (SRC_B1, b1), (SRC_B2, b2)):
            self.set_memory(addr, group_bytes(vals, fmt))

    def stream(self, fmt):
        return [E.div(C.DIV, 0, 8, 16, fmt=fmt, rm=self.rng.randrange(5)),
                E.div(C.SQRT, 0, 0, 24, fmt=fmt, rm=self.rng.randrange(5)),
                E.div(C.RDIV, 0, 8, 24, fmt=fmt, rm=self.rng.randrange(5))]

    async def body(self):
        g = self.g
        if not self.start_report_monitor():
            return
        await self.reg_write(C.REG_IRQ_EN, C.IRQ_FAULT)
        self.rng = self.cfg.rng("div_stream_residue")
        beats = 8 * g.vreg_bytes // g.beat_bytes
        targets = [(0, 0), (0, 1), (g.nlanes - 1, 1), (g.nlanes // 2, 0)]
        out = 0x20000
        for n, kind in enumerate(KINDS * 2):
            fmt = FMTS[n % len(FMTS)]
            lane, sub = targets[n % len(targets)]
            if fmt == C.FP64:
                sub = 0
            sew = ELEM_W[fmt]
            vl = 8 * g.vlen // sew
            first_iter = {"first": 0, "middle": beats // 2, "last": beats - 1,
                          "next": beats}[kind]
            label = f"{C.FMT_NAMES[fmt]} lane {lane} sub {sub}, checked element in the " \
                    f"{kind} beat"
            self.operands(fmt, lane, sub, first_iter)
            await self.send([E.setvl(vl, sew, 8), E.load(8, SRC_A, sew=sew),
                             E.load(16, SRC_B1, sew=sew), E.load(24, SRC_B2, sew=sew),
                             E.fence()])
            await self.drain()
            await self.inject(PIPE_DIV, lane, BLK_DIV, sub)
            stream = self.stream(fmt)
            hit = 1 if kind == "next" else 0
            await self.send(stream[:hit + 1])
            self.sb.machine_check((self.sb.model.seq - 1) & 0xFFFF, C.C_RESIDUE)
            await self.send(stream[hit + 1:])
            await self.drain()
            await self.check_safety(label, PIPE_DIV, lane, BLK_DIV, sub)
            await self.clear(BLK_DIV)
            # the machine-checked destination is unspecified: overwrite it
            self.set_memory(FILL, pack(rand_elems(fmt, vl, self.rng), sew))
            await self.send([E.clrtrap(), E.setvl(vl, sew, 8), E.load(0, FILL, sew=sew)])
            await self.drain()
            await self.send(self.stream(fmt) + [E.store(0, out, sew=sew), E.fence()])
            out += 8 * g.vreg_bytes
            await self.drain()
            await self.check_quiet(f"{label}: the stream again without an injection")
