"""AXI4 write side of the testbench memory: the package's AxiRamWrite with
SLVERR/DECERR write responses for bursts that touch chosen bus beats, and
write responses of different IDs returned out of order.

The AW of each burst is recorded as it is received; when the package has
taken the burst's last W beat, its B gets the error of the first failing beat
of that burst, if any. Data of a failing burst is still written (the
specification leaves it unspecified).

Order modes (`order`): "reorder" (the default) holds each B for a random
0..`b_jitter` cycles and then sends, each cycle, the oldest held B of a
randomly chosen ID whose B is due, so B responses of different IDs overtake
each other and those of one ID stay in order; "in_order" sends B in the order
the bursts completed, at once. `reordered` counts B responses sent while an
older one of another ID was still held.
"""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamWrite
from cocotbext.axi.constants import AxiResp

ORDERS = ("reorder", "in_order")


class OgvAxiRamWrite(AxiRamWrite):
    def __init__(self, bus, clock, reset, size, mem, rng=None, order="reorder", b_jitter=8):
        if order not in ORDERS:
            raise ValueError(f"write order {order!r} is not one of {ORDERS}")
        self.err_map = {}
        self.protocol_errors = []
        self.bursts = 0
        self.order = order
        self.b_jitter = b_jitter
        self.rng = rng
        self.reordered = 0
        self._aw_log = deque()
        self._held = {}        # BID -> deque of [seq, due cycle, B]
        self._seq = 0
        self._cycle = 0
        self._b_task = None
        super().__init__(bus, clock, reset, reset_active_level=False, size=size, mem=mem)
        recv = self.aw_channel.recv
        self._send_b = self.b_channel.send

        async def aw_recv():
            aw = await recv()
            self._aw_log.append(aw)
            return aw

        async def b_send(b):
            aw = self._aw_log.popleft()
            resp = self._burst_resp(aw)
            if resp != AxiResp.OKAY:
                b.bresp = resp
            if self.order == "in_order" or self.rng is None:
                await self._send_b(b)
                return
            due = self._cycle + (self.rng.randint(0, self.b_jitter) if self.b_jitter else 0)
            self._held.setdefault(int(b.bid), deque()).append([self._seq, due, b])
            self._seq += 1

        self.aw_channel.recv = aw_recv
        self.b_channel.send = b_send
        cocotb.start_soon(self._count_cycles())

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.clock)
            self._cycle += 1

    def _burst_resp(self, aw):
        addr = int(aw.awaddr)
        beats = int(aw.awlen) + 1
        nbytes = 2 ** int(aw.awsize)
        self.bursts += 1
        if int(aw.awburst) != 1:
            self.protocol_errors.append(f"AW burst type {int(aw.awburst)} is not INCR")
        cur = addr - addr % nbytes
        for _ in range(beats):
            word = (cur // self.byte_lanes * self.byte_lanes) % self.size
            if word in self.err_map:
                return self.err_map[word]
            cur += nbytes
        return AxiResp.OKAY

    async def _release(self):
        # one held B per cycle into the channel (whose pause generator adds
        # the B valid gaps), at most one waiting there
        while True:
            await RisingEdge(self.clock)
            if self.b_channel.count() >= 1:
                continue
            due = [q for q in self._held.values() if q[0][1] <= self._cycle]
            if not due:
                continue
            q = self.rng.choice(due)
            seq, _, b = q.popleft()
            if any(o[0][0] < seq for o in self._held.values() if o):
                self.reordered += 1
            if not q:
                del self._held[int(b.bid)]
            self.b_channel.send_nowait(b)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self._aw_log.clear()
            self._held.clear()
            if self._b_task is not None:
                self._b_task.cancel()
                self._b_task = None
        elif self._b_task is None:
            self._b_task = cocotb.start_soon(self._release())
