"""Divide throughput (the specification's target for the main configuration:
a stream of independent LMUL-8 divisions and square roots in FP64 and FP32
keeps each lane's recurrence busy in at least 90% of the cycles from its
first to its last iteration).

The divide and square root chapter defines the observable: ``ln_iter`` of
``ogv_divsqrt`` (``u_divsqrt.ln_iter`` of ``ogv_top``, one bit per lane,
the lane's ``iter_o``), high in every cycle in which that lane's recurrence
computes a digit; a lane's busy fraction over a stream is the number of
cycles with its bit high divided by the cycles from its first high cycle to
its last. The test samples it every core clock cycle (the read-only phase
after each rising edge); when the signal is not visible the test fails
("cannot run").

Three streams, each after an idle drain, no back-pressure anywhere, VL =
VLMAX at LMUL 8, every element iterating (finite positive normal operands
whose FP64 and FP32 readings are both normal, so every lane computes every
pass): FP64 (DIV, SQRT, DIV, SQRT), FP32 (the same) and both formats
alternating (FP64 DIV, FP32 SQRT, FP64 SQRT, FP32 DIV, a SETVL between
them). Destinations alternate between v0 and v24 (sources v8 and v16), so
the instructions are independent. Per stream and lane the figure is
printed; in the main configuration each must be at least 90%. The
safety-monitor configuration prints its figures (no target). Values and
flags are checked by the responses and the end-of-test register dump
against the reference model."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

TARGET = 0.90


def dual_normal(rng):
    """64 bits that are a positive normal FP64 value and two positive normal
    FP32 values near one."""
    hi = 0x3F800000 | rng.getrandbits(23)
    lo = (rng.randint(0x7C, 0x82) << 23) | rng.getrandbits(23)
    return (hi << 32) | lo


@pyuvm.test()
class TestPerfDivStream(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()
        cfg.units = cfg.units | {"DIV"}

    async def sample(self, sig, nlanes, log):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            v = sig.value
            bits = int(v) if v.is_resolvable else 0
            if not v.is_resolvable:
                log["unresolved"] += 1
            for ln in range(nlanes):
                if (bits >> ln) & 1:
                    log["high"][ln].append(self.probe.cycle)

    def figures(self, log, label):
        out = []
        for ln, cyc in enumerate(log["high"]):
            if not cyc:
                self.fail(f"{label}: lane {ln}'s recurrence never iterated")
                out.append(0.0)
                continue
            span = cyc[-1] - cyc[0] + 1
            out.append(len(cyc) / span)
            self.logger.info(f"{label}: lane {ln} busy {len(cyc)} of {span} cycles "
                             f"({100.0 * len(cyc) / span:.1f}%)")
        return out

    async def body(self):
        g = self.g
        try:
            sig = self.dut.u_divsqrt.ln_iter
        except AttributeError as exc:
            self.fail(f"cannot run: u_divsqrt.ln_iter of ogv_top is not visible ({exc})")
            return
        rng = self.cfg.rng("perf_div_stream")
        n64 = 8 * g.vlen // 64
        for reg, addr in ((8, 0x4000), (16, 0x5000)):
            self.set_memory(addr, pack([dual_normal(rng) for _ in range(n64)], 64))
        await self.send([E.setvl(n64, 64, 8), E.load(8, 0x4000, sew=64),
                         E.load(16, 0x5000, sew=64), E.fence()])
        await self.drain()
        vl = {C.FP64: n64, C.FP32: 2 * n64}
        streams = {
            "FP64": [(C.FP64, C.DIV), (C.FP64, C.SQRT), (C.FP64, C.DIV), (C.FP64, C.SQRT)],
            "FP32": [(C.FP32, C.DIV), (C.FP32, C.SQRT), (C.FP32, C.DIV), (C.FP32, C.SQRT)],
            "FP64_FP32": [(C.FP64, C.DIV), (C.FP32, C.SQRT), (C.FP64, C.SQRT),
                          (C.FP32, C.DIV)],
        }
        for name, seq in streams.items():
            frames = [E.setvl(vl[seq[0][0]], C.FMT_WIDTH[seq[0][0]], 8), E.fence()]
            await self.send(frames)
            await self.drain()
            log = {"high": [[] for _ in range(g.nlanes)], "unresolved": 0}
            task = cocotb.start_soon(self.sample(sig, g.nlanes, log))
            frames = []
            fmt_now = seq[0][0]
            for k, (fmt, funct) in enumerate(seq):
                if fmt != fmt_now:
                    frames.append(E.setvl(vl[fmt], C.FMT_WIDTH[fmt], 8))
                    fmt_now = fmt
                frames.append(E.div(funct, 0 if k % 2 == 0 else 24, 8, 16, fmt=fmt,
                                    rm=rng.randrange(5)))
            await self.send(frames)
            await self.drain()
            task.cancel()
            self.check(not log["unresolved"], f"{name}: ln_iter unresolved in "
                                              f"{log['unresolved']} cycles")
            for ln, busy in enumerate(self.figures(log, name)):
                label = f"{name}_lane{ln}_recurrence_busy"
                if self.cfg.config_id == 0:
                    self.perf_check(label, busy, f">= {TARGET:.2f} (specification)",
                                    busy >= TARGET)
                else:
                    self.perf.append((label, busy, "none in this configuration", True))
