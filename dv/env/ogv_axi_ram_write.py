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

`hold_next_b()` (reorder mode, off unless a test calls it) arms one directed
hold: the B of the next burst that completes after the call (the next one
with a given AWADDR, if the call names one) is held, with every later B of
its ID behind it, until a younger B of another ID has been sent; then it gets
the usual random 0..`b_jitter` cycles. So one B is overtaken for certain
whenever a younger burst of another ID completes while it is held. A hold
that nothing overtakes within `limit` cycles is released anyway (no B is held
forever) and counted in `holds_expired`; `holds_overtaken` counts the holds
that were overtaken.
Without the call the B path and its random draws are unchanged.

Channel dependency modes (`wr_dep`), both legal for a subordinate (AMBA AXI4,
Dependencies between channel handshake signals):
- "none" (the default): AW and W are accepted independently, each under its
  own random back-pressure.
- "aw_after_w": AWREADY is high only while WVALID is high, or while W beats
  beyond those of the addresses already accepted are held (the W beats of the
  burst whose AW waits came first): the subordinate waits for a W beat before
  it accepts an address. It still takes W beats before their AW (up to the W
  channel's two-beat buffer), so a master that waits for AWREADY before it
  offers W hangs.
- "w_after_aw": WREADY is high only while the memory holds the address of the
  burst of the next W beat (its AW was accepted in an earlier cycle).
The gated READY comes from the handshakes of each clock edge, the channel's
two-beat buffer and its random back-pressure; in the first mode also from
the current WVALID, driven 1 ps after the edge, so that AWREADY is
combinational as seen by the design; in the second mode it is driven at the
edge (registered, as the package's READY).
W beats go to the bursts in AW order (AXI4 has no WID) in every mode: the
package takes each burst's address first and then its beats, in order, from
the W buffer, whether they arrived before or after the address.
`w_early` counts the bursts with a W beat accepted before their AW,
`w_ahead_max` the most W beats held ahead of their addresses, `burst_beats`
the completed bursts by their number of beats; a handshake against its
mode's rule is a protocol error (a defect of the gate).
"""

from collections import Counter, deque

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiRamWrite
from cocotbext.axi.constants import AxiResp

ORDERS = ("reorder", "in_order")
WR_DEPS = ("none", "aw_after_w", "w_after_aw")


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


class OgvAxiRamWrite(AxiRamWrite):
    def __init__(self, bus, clock, reset, size, mem, rng=None, order="reorder", b_jitter=8,
                 wr_dep="none"):
        if order not in ORDERS:
            raise ValueError(f"write order {order!r} is not one of {ORDERS}")
        if wr_dep not in WR_DEPS:
            raise ValueError(f"write dependency {wr_dep!r} is not one of {WR_DEPS}")
        self.wr_dep = wr_dep
        self.burst_beats = Counter()
        self.aw_beats = 0      # beats of the bursts whose AW was accepted
        self.w_beats = 0       # W beats accepted
        self.w_early = 0
        self.w_ahead_max = 0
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
        self._hold_armed = None   # cycle limit of the next directed hold
        self._hold_addr = None    # its burst address (None: any burst)
        self._hold = None         # [held entry, its BID, release cycle limit]
        self.holds_overtaken = 0
        self.holds_expired = 0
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
            if self._hold_armed is not None and self._hold is None \
                    and self._hold_addr in (None, int(aw.awaddr)):
                # directed hold: not due until a younger B of another ID is sent
                entry = [self._seq, None, b]
                self._hold = [entry, int(b.bid), self._cycle + self._hold_armed]
                self._hold_armed = None
            else:
                due = self._cycle + (self.rng.randint(0, self.b_jitter) if self.b_jitter else 0)
                entry = [self._seq, due, b]
            self._held.setdefault(int(b.bid), deque()).append(entry)
            self._seq += 1

        self.aw_channel.recv = aw_recv
        self.b_channel.send = b_send
        cocotb.start_soon(self._count_cycles())
        if wr_dep != "none":
            gated = self.aw_channel if wr_dep == "aw_after_w" else self.w_channel
            cond = self._aw_gate if wr_dep == "aw_after_w" else self._w_gate
            self._gate_channel(gated, cond, settle=wr_dep == "aw_after_w")

    # ------------------------------------------------------ dependency modes
    def _aw_gate(self):
        return _hi(self.w_channel.valid) or self.w_beats > self.aw_beats

    def _w_gate(self):
        return self.aw_beats > self.w_beats

    def _gate_channel(self, ch, cond, settle):
        """Replace the sink loop of channel ch by one that samples the
        handshakes at each edge (the channel's as the package's loop does,
        and the counts of both channels) and drives READY from cond(), the
        channel's buffer and its back-pressure: at the edge, or with settle
        1 ps later (cond then sees the design's outputs of the new cycle)."""
        clock = self.clock

        async def run():
            edge = RisingEdge(clock)
            while True:
                await edge
                self._count_handshakes()
                if _hi(ch.ready) and _hi(ch.valid):
                    obj = ch._transaction_obj()
                    ch.bus.sample(obj)
                    ch.queue.put_nowait(obj)
                    ch.active_event.set()
                if settle:
                    await Timer(1, unit="ps")
                ready = int(cond() and not ch.full() and not ch.pause)
                cur = ch.ready.value
                if not cur.is_resolvable or int(cur) != ready:
                    ch.ready.value = ready

        ch._run = run
        if ch._run_cr is not None:
            ch._run_cr.kill()
            ch._run_cr = cocotb.start_soon(run())

    def _count_handshakes(self):
        """The AW and W handshakes of this edge (called by the gate loop)."""
        aw, w = self.aw_channel, self.w_channel
        aw_prev, w_prev = self.aw_beats, self.w_beats   # before this edge
        if _hi(aw.valid) and _hi(aw.ready):
            if w_prev > aw_prev:   # W beats of this burst came first
                self.w_early += 1
            elif self.wr_dep == "aw_after_w" and not _hi(w.valid):
                self.protocol_errors.append(
                    f"cycle {self._cycle}: AW accepted with no W beat offered or held")
            self.aw_beats += int(aw.bus.awlen.value) + 1
        if _hi(w.valid) and _hi(w.ready):
            if self.wr_dep == "w_after_aw" and aw_prev <= w_prev:
                self.protocol_errors.append(f"cycle {self._cycle}: W beat accepted before its AW")
            self.w_beats += 1
        self.w_ahead_max = max(self.w_ahead_max, self.w_beats - self.aw_beats)

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.clock)
            self._cycle += 1

    def _burst_resp(self, aw):
        addr = int(aw.awaddr)
        beats = int(aw.awlen) + 1
        nbytes = 2 ** int(aw.awsize)
        self.bursts += 1
        self.burst_beats[beats] += 1
        if int(aw.awburst) != 1:
            self.protocol_errors.append(f"AW burst type {int(aw.awburst)} is not INCR")
        cur = addr - addr % nbytes
        for _ in range(beats):
            word = (cur // self.byte_lanes * self.byte_lanes) % self.size
            if word in self.err_map:
                return self.err_map[word]
            cur += nbytes
        return AxiResp.OKAY

    def hold_next_b(self, addr=None, limit=2000):
        """Hold the B of the next burst that completes (with AWADDR addr, when
        given) until a younger B of another ID was sent, at most limit cycles
        (see the module comment). Reorder mode only."""
        if self.order != "reorder" or self.rng is None:
            raise ValueError("a directed B hold needs the reorder mode")
        self._hold_armed = limit
        self._hold_addr = addr

    @property
    def hold_pending(self):
        """True while a directed hold is armed or holds its B."""
        return self._hold_armed is not None or self._hold is not None

    def _due_again(self, entry):
        entry[1] = self._cycle + (self.rng.randint(0, self.b_jitter) if self.b_jitter else 0)

    async def _release(self):
        # one held B per cycle into the channel (whose pause generator adds
        # the B valid gaps), at most one waiting there
        while True:
            await RisingEdge(self.clock)
            if self._hold is not None and self._cycle >= self._hold[2]:
                self.holds_expired += 1
                self._due_again(self._hold[0])
                self._hold = None
            if self.b_channel.count() >= 1:
                continue
            due = [q for q in self._held.values()
                   if q[0][1] is not None and q[0][1] <= self._cycle]
            if not due:
                continue
            q = self.rng.choice(due)
            seq, _, b = q.popleft()
            if any(o[0][0] < seq for o in self._held.values() if o):
                self.reordered += 1
            if not q:
                del self._held[int(b.bid)]
            self.b_channel.send_nowait(b)
            # overtaken: a younger B of another ID went out first
            if self._hold is not None and int(b.bid) != self._hold[1] \
                    and seq > self._hold[0][0]:
                self.holds_overtaken += 1
                self._due_again(self._hold[0])
                self._hold = None

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self.aw_beats = self.w_beats = 0
            self._aw_log.clear()
            self._held.clear()
            self._hold_armed = None
            self._hold = None
            if self._b_task is not None:
                self._b_task.cancel()
                self._b_task = None
        elif self._b_task is None:
            self._b_task = cocotb.start_soon(self._release())
