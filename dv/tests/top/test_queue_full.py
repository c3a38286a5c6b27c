"""Full command queue and full completion queue.

Phase 1: m_rsp TREADY held low while one-beat commands stream in without gaps.
Commit stalls on the full response path, the completion queue fills, issue
stalls and the command queue fills: s_cmd TREADY must drop, and not before
the two queues of the specification (command queue and completion queue
entries) have taken their commands.

Phase 2: one load with a 600-cycle read latency, then independent FMAs. The
FMAs complete but cannot commit behind the load, so the completion queue fills
with finished work; no response may leave before the load's, s_cmd TREADY
must drop, and not before the two queues are full. Releasing the back-pressure
or returning the load data must then drain every response in order (checked
by the scoreboard), and the registers are compared through the VRF dump."""

import cocotb
import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

HOLD_CYCLES = 400
SLOW_READ = 600


@pyuvm.test()
class TestQueueFull(OgvBaseTest):
    def configure(self, cfg):
        cfg.quiet()

    def queues(self):
        return self.g.cmdq_depth + self.g.cq_depth

    async def hold_and_check(self, name, frames):
        """Stream frames while the response path is blocked; after HOLD_CYCLES
        check that s_cmd stalled, that no response left, and how many commands
        the unit took. Returns the task sending the frames."""
        p = self.probe
        p.clear()
        task = cocotb.start_soon(self.send(frames))
        await self.cycles(HOLD_CYCLES)
        beats = len(p.cmd_cycles)
        taken = 0
        used = 0
        for f in frames:  # commands wholly accepted
            if used + len(f) > beats:
                break
            used += len(f)
            taken += 1
        d = self.dut
        stalled = int(d.s_cmd_tvalid.value) == 1 and int(d.s_cmd_tready.value) == 0
        self.logger.info(f"{name}: {taken} commands ({beats} beats) accepted in "
                         f"{HOLD_CYCLES} cycles with no response drained; s_cmd "
                         f"{'stalled' if stalled else 'not stalled'}; "
                         f"{len(p.rsp_cycles)} responses")
        self.check(stalled, f"{name}: s_cmd TREADY did not drop with both queues full")
        self.check(taken < len(frames), f"{name}: every command was accepted")
        self.check(taken >= self.queues(),
                   f"{name}: s_cmd stalled after {taken} commands, fewer than the "
                   f"{self.g.cmdq_depth} command-queue plus {self.g.cq_depth} "
                   f"completion-queue entries")
        self.check(len(p.rsp_cycles) == 0, f"{name}: {len(p.rsp_cycles)} responses left "
                   "while the response path or the oldest command was blocked")
        return task

    async def body(self):
        vl = self.g.vlen // 32
        n = 4 * self.queues() + 8
        await self.send([E.setvl(vl, 32, 1), E.load(16, 0x1000), E.load(17, 0x1400)])
        await self.drain()

        # phase 1: responses blocked
        self.env.rsp_mon.set_backpressure(1.0)
        frames = []
        for k in range(n):
            if k % 3 == 0:
                frames.append(E.getflags(htag=k))
            elif k % 3 == 1:
                frames.append(E.fma(C.MACC, k % 8, 16, 17, htag=k))
            else:
                frames.append(E.setrm(k % 5, htag=k))
        task = await self.hold_and_check("blocked responses", frames)
        self.env.rsp_mon.set_backpressure(0.0)
        await task
        await self.drain()

        # phase 2: a slow load at the head of the completion queue
        self.env.mem.rd.latency = SLOW_READ
        frames = [E.load(8, 0x2000, htag=0x100)]
        frames += [E.fma(C.MACC, k % 8, 16, 17, htag=0x101 + k) for k in range(n)]
        task = await self.hold_and_check("slow load", frames)
        await task
        await self.drain()
        self.env.mem.rd.latency = self.cfg.rd_latency
