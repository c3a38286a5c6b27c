"""Quiesce during a trap restore (clock gating chapter, Quiesce handshake,
faults during the drain: the trap sequence and history restore finish
before the commit unit is idle, and the acknowledge follows).

With the OF trap enabled, an LMUL-8 FP32 multiply that overflows (one
element of its source is the largest finite value) is followed by four
younger LMUL-8 FMAs into other groups; their destination beats are saved
in the history buffer and restored, youngest first, when the multiply
traps at commit. The request is raised in the first cycle of the restore
(``hb.rst_valid`` seen), or, in a second round, a few cycles before the
trap (while the multiply runs), so that the trap happens during the drain.
Checks: the acknowledge rises after the last restore write (all of them
done) and after the TRAP and FLUSHED responses (quiesce monitor: every
accepted command's response before the rise); while quiesced no command
beat is accepted, no AXI valid, every region gated; after the drop a
CLRTRAP, and the register file compared with the model (every restored
beat holds its old value). Responses against the model."""

import cocotb
from cocotb.triggers import RisingEdge
import pyuvm

from env.ogv_cg_base import OgvCgBase
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

BIG32, ONE32 = 0x7F7FFFFF, 0x3F800000


@pyuvm.test()
class TestQuiesceTrap(OgvCgBase):
    async def restore_mon(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            v = d.hb.rst_valid.value
            if v.is_resolvable and int(v):
                self.restores.append(self.probe.cycle)

    async def round(self, rng, early, label):
        g = self.g
        n = 8 * g.vlen // 32
        self.restores = []
        frames = [E.fma(C.MUL, 0, 8, 8, htag=0x100)]
        for k, vd in enumerate((16, 24)):
            frames.append(E.fma(C.MACC, vd, 8, 8, htag=0x101 + k))
        frames.append(E.fma(C.ADD, 16, 24, 24, htag=0x103))
        frames.append(E.fma(C.MUL, 24, 16, 16, htag=0x104))
        if early:
            self.dut.quiesce_req_i.value = 0
            await self.send(frames)
            await self.cycles(rng.randint(2, 8))
            self.dut.quiesce_req_i.value = 1
        else:
            await self.send(frames)
            t0 = self.probe.cycle
            while not self.restores and self.probe.cycle - t0 < 5000:
                await self.cycles(1)
            self.check(bool(self.restores), f"{label}: no history restore seen")
            self.dut.quiesce_req_i.value = 1
        t_req = self.probe.cycle
        t = await self.quiesce(label, hold=100)
        if t is not None:
            last = max(self.restores) if self.restores else None
            self.logger.info(f"{label}: request at {t_req}, restores {len(self.restores)} "
                             f"cycles ({self.restores[:1]} .. {last}), acknowledge at {t}")
            self.check(last is not None and t > last,
                       f"{label}: acknowledge at {t} before the last restore write at {last}")
            self.check(self.restores and min(self.restores) <= t_req + 1 or early,
                       f"{label}: the request did not come during the restore")
        await self.drain()
        await self.send([E.clrtrap(), E.setvl(n, 32, 8)])
        await self.check_vrf_now(f"{label}: after the restore")
        await self.send([E.setvl(n, 32, 8)])

    async def body(self):
        rng = self.cfg.rng("qtrap")
        g = self.g
        n = 8 * g.vlen // 32
        vals = [ONE32] * n
        vals[rng.randrange(n)] = BIG32
        self.set_memory(0x4000, pack(vals, 32))
        await self.send([E.setvl(n, 32, 8), E.load(8, 0x4000), E.settrap(C.OF), E.fence()])
        await self.drain()
        cocotb.start_soon(self.restore_mon())
        await self.round(rng, False, "request at the restore")
        await self.round(rng, True, "request before the trap")
