"""Quiesce with a command frame half sent (clock gating chapter, Quiesce
handshake, step 1: the command port stops at the next command boundary; a
frame already started is accepted to its TLAST beat first; the drain waits
for the host to complete the frame).

The command source is paused right after a chosen beat of a multi-beat
frame (strided load: 3 beats, after beat 0 and after beat 1; unit-stride
load and vector-scalar FMA: 2 beats, after beat 0), with a one-beat FMA
queued behind it, and the request is raised. For 300 cycles: no
acknowledge, and ``s_cmd_tready`` is high (the port still takes the rest
of the started frame). Then the source resumes: the rest of the frame is
accepted, the frame behind it is not (the port stops at the boundary), the
acknowledge rises once the started command has completed (quiesce
monitor), and while quiesced no beat is accepted. After the drop the
queued FMA is accepted and completes. A request raised with no frame
started stops the port before the next frame's first beat. Every response
and the register dump against the model."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
import pyuvm

from env.ogv_cg_base import OgvCgBase
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestQuiesceFrame(OgvCgBase):
    def configure(self, cfg):
        cfg.cmd_gap = 0.0
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED})

    async def pause_after(self, word):
        """Pause the command source once the beat `word` is offered, so it is
        the last beat taken."""
        d = self.dut
        src = self.env.driver.source
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            v = d.s_cmd_tdata.value
            if int(d.s_cmd_tvalid.value) == 1 and v.is_resolvable and int(v) == word:
                src.pause = True
                return

    async def case(self, frame, k, label):
        d = self.dut
        src = self.env.driver.source
        src.pause = False
        behind = E.fma(C.ADD, 20, 8, 9, htag=0x7000 + len(self.qmon.acks))
        watcher = cocotb.start_soon(self.pause_after(frame[k]))
        await self.send([frame, behind])
        await watcher
        await RisingEdge(d.clk)
        # the chosen beat has been taken (or is taken at the next edge)
        for _ in range(8):
            if self.qmon.first_beat is not None:
                break
            await self.cycles(1)
        self.check(self.qmon.first_beat is not None, f"{label}: the frame did not start")
        frames0 = self.qmon.frames
        beats0 = self.qmon.beats
        acks0 = len(self.qmon.acks)
        d.quiesce_req_i.value = 1
        ready_low = 0
        for _ in range(300):
            await self.cycles(1)
            if int(d.s_cmd_tready.value) == 0:
                ready_low += 1
        self.probe.last_progress = self.probe.cycle
        self.check(len(self.qmon.acks) == acks0, f"{label}: acknowledged with a frame half sent")
        self.check(int(d.s_cmd_tready.value) == 1,
                   f"{label}: s_cmd_tready low with a frame half sent (the port must take "
                   f"the rest of the frame); low in {ready_low} of 300 cycles")
        src.pause = False
        t = await self.quiesce(label, hold=150)
        self.check(t is not None, f"{label}: no acknowledge after the frame completed")
        # the started frame was completed, the one behind it was not taken before the ack
        acc = self.qmon.acks[-1:] if t else []
        self.check(self.qmon.beats >= beats0 + len(frame) - k - 1,
                   f"{label}: the rest of the frame was not accepted")
        self.check(bool(acc) and acc[0][2] == frames0 + 1,
                   f"{label}: frames accepted at the acknowledge {acc[0][2] if acc else None}, "
                   f"expected {frames0 + 1} (the started frame only, not the one behind it)")
        self.logger.info(f"{label}: frames accepted {frames0} -> {self.qmon.frames} "
                         f"(acknowledge {acc})")
        await self.drain()

    async def body(self):
        g = self.g
        n32 = g.vlen // 32
        await self.send([E.setvl(n32, 32, 1), E.load(8, 0x1000), E.load(9, 0x2000), E.fence()])
        await self.drain()
        cases = [
            (E.load(10, 0x3000, funct=C.LS_STRIDED, stride=8, htag=0x51), 0, "strided, 1 of 3"),
            (E.load(11, 0x3400, funct=C.LS_STRIDED, stride=12, htag=0x52), 1, "strided, 2 of 3"),
            (E.load(12, 0x3800, htag=0x53), 0, "unit stride, 1 of 2"),
            (E.fma(C.MUL, 13, 8, 9, scalar=0x40000000, htag=0x54), 0, "vector-scalar FMA"),
        ]
        for frame, k, label in cases:
            await self.case(frame, k, label)
        # no frame started: the port stops before the next frame
        d = self.dut
        d.quiesce_req_i.value = 1
        await self.cycles(4)
        n0 = self.qmon.frames
        await self.send([E.fma(C.ADD, 21, 8, 9, htag=0x60)])
        await self.cycles(300)
        self.probe.last_progress = self.probe.cycle
        self.check(self.qmon.frames == n0 and self.qmon.first_beat is None,
                   "a frame was accepted after the request with no frame started")
        d.quiesce_req_i.value = 0
        await self.drain()
