"""AXI4 read side of the testbench memory: the package's AxiRamRead extended
with pipelined read latency (every burst is due a fixed number of cycles,
plus a random jitter, after its AR handshake, so that many bursts overlap),
out-of-order return and SLVERR/DECERR on chosen bus beats.

Order modes (`order`):
- "reorder" (the default): bursts of different IDs return in any order and
  their R beats interleave, as AXI4 allows; bursts of one ID, and the beats
  of one burst, stay in AR order. Each cycle one beat is taken from a burst
  that is due: the burst of the previous beat again with probability `stay`,
  otherwise the head burst of a randomly chosen ID that has one due.
- "in_order": bursts return whole, in AR order, each not before it is due.

rresp of a beat comes from err_map, keyed by the bus-aligned beat address; the
data of a failing beat is still the memory data. R valid gaps come from the
channel's pause generator (the memory agent's back-pressure). `reordered`
counts bursts whose first beat went out while an older burst of another ID
was unfinished, `interleaved` beats that switched ID inside an unfinished
burst.

A burst whose AR address is in ``lost`` is never answered (a lost response,
for the AXI-timeout recovery test); ``lost_seen`` counts such bursts. A reset
drops every pending burst.
"""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamRead
from cocotbext.axi.constants import AxiResp

ORDERS = ("reorder", "in_order")


class _Burst:
    __slots__ = ("seq", "due", "arid", "cur", "nbytes", "beats", "sent")

    def __init__(self, seq, due, arid, addr, nbytes, beats):
        self.seq = seq
        self.due = due
        self.arid = arid
        self.cur = addr - addr % nbytes
        self.nbytes = nbytes
        self.beats = beats
        self.sent = 0


class OgvAxiRamRead(AxiRamRead):
    def __init__(self, bus, clock, reset, size, mem, rng, latency=1, jitter=0,
                 order="reorder", stay=0.5):
        if order not in ORDERS:
            raise ValueError(f"read order {order!r} is not one of {ORDERS}")
        self.latency = latency
        self.jitter = jitter
        self.order = order
        self.stay = stay
        self.rng = rng
        self.err_map = {}
        self.lost = set()
        self.lost_seen = 0
        self.protocol_errors = []
        self.bursts = 0
        self.reordered = 0
        self.interleaved = 0
        self._by_id = {}       # ARID -> deque of bursts in AR order
        self._seq = 0
        self._last = None      # burst of the previous beat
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
            self._by_id.clear()
            self._last = None
        elif self._r_task is None:
            self._r_task = cocotb.start_soon(self._return_data())

    async def _process_read(self):
        # Accept AR as fast as the pause generator allows; the data side runs apart.
        while True:
            ar = await self.ar_channel.recv()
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
                continue
            extra = self.rng.randint(0, self.jitter) if self.jitter else 0
            burst = _Burst(self._seq, self._cycle + self.latency + extra, arid, addr, nbytes,
                           beats)
            self._seq += 1
            self._by_id.setdefault(arid, deque()).append(burst)

    def _pick(self):
        """The burst that sends the next beat, or None when none may."""
        heads = [q[0] for q in self._by_id.values()]
        if not heads:
            return None
        if self.order == "in_order":
            oldest = min(heads, key=lambda b: b.seq)
            if self._last is not None and self._last.sent < self._last.beats:
                return self._last
            return oldest if oldest.due <= self._cycle else None
        due = [b for b in heads if b.due <= self._cycle]
        if not due:
            return None
        last = self._last
        if last is not None and last in due and self.rng.random() < self.stay:
            return last
        return self.rng.choice(due)

    def _beat(self, b):
        """The R beat of burst b's next beat; retires the burst after its last."""
        heads = [q[0] for q in self._by_id.values()]
        if b.sent == 0 and any(h.seq < b.seq and h.arid != b.arid for h in heads):
            self.reordered += 1
        last = self._last
        if last is not None and last is not b and 0 < last.sent < last.beats:
            self.interleaved += 1
        word = b.cur // self.byte_lanes * self.byte_lanes
        r = self.r_channel._transaction_obj()
        r.rid = b.arid
        r.rlast = int(b.sent == b.beats - 1)
        r.rresp = self.err_map.get(word % self.size, AxiResp.OKAY)
        r.rdata = int.from_bytes(self.read(word % self.size, self.byte_lanes), "little")
        b.cur += b.nbytes
        b.sent += 1
        self._last = b
        if b.sent == b.beats:
            q = self._by_id[b.arid]
            q.popleft()
            if not q:
                del self._by_id[b.arid]
        return r

    async def _return_data(self):
        # Up to two beats wait in the channel's queue, so that R can be busy
        # every cycle while each beat is chosen at most two beats ahead.
        while True:
            await RisingEdge(self.clock)
            while self.r_channel.count() < 2:
                b = self._pick()
                if b is None:
                    break
                self.r_channel.send_nowait(self._beat(b))
