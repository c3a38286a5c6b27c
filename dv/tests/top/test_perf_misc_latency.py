"""Latency of the misc and convert pipe per operation class, no back-pressure.
Chains of 32 dependent single-beat instructions (VL = one beat of FP32
elements), each reading the previous one's destination: MVVV and SGNJX for
the short operations, CVT FP32 to FP32 and FP32 to int32 / int32 to FP32
for the converts. In the steady state the responses come one link apart:
cycles per link = (last response - response of link 8) / (links in
between). The misc and convert pipe chapter's latency table (an immediate
write grant): a dependent instruction's read of a short-operation result is
granted 5 cycles after the grant of the last read of its producer's beat,
and of a convert result 8 cycles after: the shared read port's request comes
from a register of the pipe, decided a cycle before it is presented (misc
chapter, Read sequencer), so a dependent read is decided in the first cycle
its beat is written and granted in the next. The checked chains alternate
between two registers, so no write waits for a WAR check (main
configuration; the safety-monitor
configuration prints its figures). The same chains with the destination
equal to the source (an in-place chain: each write waits for its own
instruction's read of the older generation, WAR) are measured and printed
without a check, and so is the single-instruction latency (command beat on
s_cmd to response) after an idle drain."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

LINKS = 32
TARGET = {"short": 5, "cvt": 8}


@pyuvm.test()
class TestPerfMiscLatency(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.units = cfg.units | {"MISC"}

    def chain(self, kind):
        """Frames of two links: each reads v1 or v3 (and v2 for SGNJX)."""
        alternate = {
            "mvvv": (C.MVVV, None), "sgnjx": (C.SGNJX, None),
            "cvt_fp32": (C.CVT, (C.T_FP32, C.T_FP32)),
        }
        if kind == "cvt_int":
            return [E.misc(C.CVT, 3, 0, 1, stype=C.T_FP32, dtype=C.T_I32),
                    E.misc(C.CVT, 1, 0, 3, stype=C.T_I32, dtype=C.T_FP32)]
        base = kind.replace("_inplace", "")
        funct, types = alternate[base]
        st, dt = types or (0, 0)
        if kind.endswith("_inplace"):
            return [E.misc(funct, 1, 2, 1, stype=st, dtype=dt)] * 2
        return [E.misc(funct, 3, 2, 1, stype=st, dtype=dt),
                E.misc(funct, 1, 2, 3, stype=st, dtype=dt)]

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
                          ("cvt_int", "cvt"), ("mvvv_inplace", None),
                          ("sgnjx_inplace", None), ("cvt_fp32_inplace", None)):
            single, per_link = await self.measure(kind)
            if single is not None:
                self.perf.append((f"misc_{kind}_single_cycles", single, "none", True))
            if per_link is None:
                continue
            name = f"misc_{kind}_chain_cycles_per_link"
            if self.cfg.config_id == 0 and cls is not None:
                self.perf_check(name, per_link, f"<= {TARGET[cls]} (misc chapter)",
                                per_link <= TARGET[cls])
            else:
                self.perf.append((name, per_link, "none (printed)", True))
