"""AXI4 read side of the testbench memory: the package's AxiRamRead extended
with pipelined read latency (every burst returns its first beat a fixed number
of cycles, plus a random jitter, after its AR handshake, so that many bursts
overlap), and SLVERR/DECERR on chosen bus beats.

Bursts return in AR order. rresp of a beat comes from err_map, keyed by the
bus-aligned beat address; the data of a failing beat is still the memory data.
A burst whose AR address is in ``lost`` is never answered (a lost response,
for the AXI-timeout recovery test); ``lost_seen`` counts such bursts. A reset
drops every pending burst.
"""

from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiRamRead
from cocotbext.axi.constants import AxiResp


class OgvAxiRamRead(AxiRamRead):
    def __init__(self, bus, clock, reset, size, mem, rng, latency=1, jitter=0):
        self.latency = latency
        self.jitter = jitter
        self.rng = rng
        self.err_map = {}
        self.lost = set()
        self.lost_seen = 0
        self.protocol_errors = []
        self.bursts = 0
        self._pending = deque()
        self._pending_event = Event()
        self._cycle = 0
        self._r_task = None
        super().__init__(bus, clock, reset, reset_active_level=False, size=size, mem=mem)
        cocotb.start_soon(self._count_cycles())

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.clock)
            self._cycle += 1

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._r_task is not None:
                self._r_task.cancel()
                self._r_task = None
            self._pending.clear()
        elif self._r_task is None:
            self._r_task = cocotb.start_soon(self._return_data())

    async def _process_read(self):
        # Accept AR as fast as the pause generator allows; the data side runs apart.
        while True:
            ar = await self.ar_channel.recv()
            extra = self.rng.randint(0, self.jitter) if self.jitter else 0
            self._pending.append((self._cycle + self.latency + extra, ar))
            self._pending_event.set()

    async def _return_data(self):
        while True:
            while not self._pending:
                self._pending_event.clear()
                await self._pending_event.wait()
            due, ar = self._pending.popleft()
            while self._cycle < due:
                await RisingEdge(self.clock)
            await self._send_burst(ar)

    async def _send_burst(self, ar):
        arid = int(ar.arid)
        addr = int(ar.araddr)
        beats = int(ar.arlen) + 1
        nbytes = 2 ** int(ar.arsize)
        self.bursts += 1
        if int(ar.arburst) != 1:
            self.protocol_errors.append(f"AR burst type {int(ar.arburst)} is not INCR")
        if (addr & 0xFFF) + beats * nbytes - (addr % nbytes) > 0x1000:
            self.protocol_errors.append(f"AR burst at 0x{addr:x} x{beats} crosses 4 KB")
        if addr in self.lost:
            self.lost_seen += 1
            return
        cur = addr - addr % nbytes
        for n in range(beats):
            word = cur // self.byte_lanes * self.byte_lanes
            r = self.r_channel._transaction_obj()
            r.rid = arid
            r.rlast = int(n == beats - 1)
            r.rresp = self.err_map.get(word % self.size, AxiResp.OKAY)
            r.rdata = int.from_bytes(self.read(word % self.size, self.byte_lanes), "little")
            await self.r_channel.send(r)
            cur += nbytes
