"""Latency of the misc and convert pipe per operation class, no back-pressure.
A chain of 32 dependent single-beat instructions (each reads the previous
one's destination; VL = one beat of FP32 elements): MVVV and SGNJX for the
short operations, CVT FP32 to FP32 and FP32 to int32 / int32 to FP32 for the
converts. In the steady state the responses come one link apart: cycles per
link = (last response - response of link 8) / (links in between). The misc
and convert pipe chapter's latency table: a dependent instruction may read a
short-operation result 4 cycles after the last read of its producer's beat
and a convert result 7 cycles after; the test checks the link figures
against those (main configuration; the safety-monitor configuration prints
its figures). Also the single-instruction latency (command beat on s_cmd to
response) per class after an idle drain, printed."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

LINKS = 32
TARGET = {"short": 4, "cvt": 7}


@pyuvm.test()
class TestPerfMiscLatency(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.units = cfg.units | {"MISC"}

    def chain(self, kind):
        """Frames of one link: reads v1 (and v2 for SGNJX), writes v1."""
        if kind == "mvvv":
            return [E.misc(C.MVVV, 3, 0, 1), E.misc(C.MVVV, 1, 0, 3)]
        if kind == "sgnjx":
            return [E.misc(C.SGNJX, 1, 2, 1)] * 2
        if kind == "cvt_fp32":
            return [E.misc(C.CVT, 1, 0, 1, stype=C.T_FP32, dtype=C.T_FP32)] * 2
        return [E.misc(C.CVT, 3, 0, 1, stype=C.T_FP32, dtype=C.T_I32),
                E.misc(C.CVT, 1, 0, 3, stype=C.T_I32, dtype=C.T_FP32)]

    async def measure(self, kind):
        vl = self.g.beat_bytes * 8 // 32
        self.set_memory(0x1000, pack([0x41200000 + 0x10000 * i for i in range(vl)], 32))
        await self.send([E.setvl(vl, 32, 1), E.load(1, 0x1000), E.load(2, 0x1000)])
        await self.drain()
        self.probe.clear()
        await self.send(self.chain(kind)[:1])
        await self.drain()
        cmd, rsp = self.probe.cmd_cycles, self.probe.rsp_cycles
        single = rsp[0] - cmd[0] if len(cmd) == 1 and len(rsp) == 1 else None
        self.check(single is not None, f"{kind} single: {len(cmd)} commands, {len(rsp)} "
                                       f"responses")
        self.probe.clear()
        await self.send(self.chain(kind) * (LINKS // 2))
        await self.drain()
        rsp = self.probe.rsp_cycles
        if not self.check(len(rsp) == LINKS, f"{kind}: {len(rsp)} responses for {LINKS}"):
            return single, None
        first = LINKS // 4
        return single, (rsp[-1] - rsp[first]) / (LINKS - 1 - first)

    async def body(self):
        for kind, cls in (("mvvv", "short"), ("sgnjx", "short"), ("cvt_fp32", "cvt"),
                          ("cvt_int", "cvt")):
            single, per_link = await self.measure(kind)
            if single is not None:
                self.perf.append((f"misc_{kind}_single_cycles", single, "none", True))
            if per_link is None:
                continue
            name = f"misc_{kind}_chain_cycles_per_link"
            if self.cfg.config_id == 0:
                self.perf_check(name, per_link, f"<= {TARGET[cls]} (misc chapter)",
                                per_link <= TARGET[cls])
            else:
                self.perf.append((name, per_link, "none (safety-monitor)", True))
