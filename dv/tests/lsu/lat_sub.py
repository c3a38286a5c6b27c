"""Latency AXI4 subordinate for the load-store unit test.

A read burst is due `latency` cycles, plus a random 0..`jitter`, after its AR
handshake. Order modes (`order`):
- "reorder" (the default): bursts of different IDs return in any order and
  their R beats interleave, as AXI4 allows; bursts of one ID, and the beats of
  one burst, stay in AR order. Each cycle without an R gap (probability
  `r_gap`) one beat is taken from a due burst: the burst of the previous beat
  again with probability `stay`, otherwise the head burst of a randomly chosen
  ID that has one due.
- "in_order": bursts are answered whole in arrival order, one beat per cycle,
  each not before it is due (the fixed-latency memory of the throughput
  figure: use jitter 0, r_gap 0).
Reads and writes of addresses in the error maps answer with the mapped
response code; reads of addresses in `hang` are accepted and never answered.
Writes apply WSTRB to the memory and answer B (BID = AWID) `b_latency` cycles
after WLAST, plus a random 0..`b_jitter` in reorder mode, where the B of
different IDs may overtake each other, except bursts whose address is in
`b_hang`, which are never answered. W beats may arrive before their AW (the
manager does not wait for AWREADY): they are held and written once the AW
arrives, in AW order. ARREADY, AWREADY and WREADY stay 1 (tests drive them),
except that with `w_after_aw` WREADY is high only while an accepted AW still
has W beats to come (set each cycle from the bursts received so far). The
AW handshake is taken from the harness's `awready_to_lsu`, which with its
`aw_wait_w` input is AWREADY only while WVALID. The memory image repeats across the address space (an address
selects byte address mod its size). With `read_at="ar"` a read burst takes
its data from the memory at its AR handshake, so a write that lands later is
not seen by it (AXI4 orders a read and a write of different IDs in neither
direction); by default ("r") each beat reads the memory when it is sent.
`reordered` and `interleaved` count
bursts that started while an older burst of another ID was unfinished, and
beats that switched ID inside an unfinished burst; `b_reordered` B responses
sent while an older one of another ID was held.
"""

import random
from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge


class LatSub:
    def __init__(self, dut, mem, bb, latency=100, rd_err=None, wr_err=None, hang=None,
                 b_latency=5, b_hang=None, order="reorder", jitter=8, r_gap=0.2, stay=0.5,
                 b_jitter=8, seed=0, read_at="r", w_after_aw=False):
        if order not in ("reorder", "in_order"):
            raise ValueError(f"order {order!r}")
        if read_at not in ("r", "ar"):
            raise ValueError(f"read_at {read_at!r}")
        self.read_at = read_at
        self.w_after_aw = w_after_aw
        self.order = order
        self.jitter = jitter
        self.r_gap = r_gap
        self.stay = stay
        self.b_jitter = b_jitter
        self.rng = random.Random(f"lat_sub:{seed}")
        self.reordered = 0
        self.interleaved = 0
        self.b_reordered = 0
        self.seq = 0
        # ARID -> deque of bursts [seq, due, rid, addr, beats, sent, data at AR or None]
        self.rd_by_id = {}
        self.dut = dut
        self.mem = mem
        self.bb = bb
        self.latency = latency
        self.rd_err = rd_err or {}  # bus-beat address -> rresp
        self.wr_err = wr_err or {}  # bus-beat address -> bresp
        self.hang = hang or set()  # burst addresses never answered
        self.b_latency = b_latency
        self.b_hang = b_hang or set()  # write bursts never answered
        self.cycle = 0
        self.awq = deque()
        self.wq = deque()  # W beats received before their AW
        self.bq = deque()
        self.cur = None
        self.wbeat = 0
        self.wresp = 0

    def init(self):
        d = self.dut
        d.m_axi_arready.value = 1
        d.m_axi_awready.value = 1
        d.m_axi_wready.value = 0 if self.w_after_aw else 1
        d.m_axi_rvalid.value = 0
        d.m_axi_rlast.value = 0
        d.m_axi_rdata.value = 0
        d.m_axi_rresp.value = 0
        d.m_axi_rid.value = 0
        d.m_axi_bvalid.value = 0
        d.m_axi_bresp.value = 0
        d.m_axi_bid.value = 0

    async def run(self):
        d = self.dut
        bb = self.bb
        while True:
            await ReadOnly()
            self.cycle += 1
            if not int(d.rst_ni.value):
                # the subordinate is reset together with the manager
                self.rd_by_id.clear()
                self.awq.clear()
                self.wq.clear()
                self.bq.clear()
                self.cur = None
                self.wbeat = 0
                self.wresp = 0
            if int(d.m_axi_arvalid.value) and int(d.m_axi_arready.value):
                # a narrow (element-sized) read is answered with its whole
                # bus beat: the element is on its byte lanes
                a = int(d.m_axi_araddr.value) // bb * bb
                n = int(d.m_axi_arlen.value) + 1
                if a not in self.hang:
                    extra = self.rng.randint(0, self.jitter) if self.jitter else 0
                    rid = int(d.m_axi_arid.value)
                    snap = None
                    if self.read_at == "ar":
                        snap = bytes(self.mem[(a + k) % len(self.mem)] for k in range(n * bb))
                    self.rd_by_id.setdefault(rid, deque()).append(
                        [self.seq, self.cycle + self.latency + extra, rid, a, n, 0, snap])
                    self.seq += 1
            if int(d.m_axi_awvalid.value) and int(d.awready_to_lsu.value):
                # a narrow write's strobes are lanes of its whole bus beat
                self.awq.append([int(d.m_axi_awaddr.value) // bb * bb,
                                 int(d.m_axi_awlen.value) + 1, int(d.m_axi_awid.value)])
            if int(d.m_axi_wvalid.value) and int(d.m_axi_wready.value):
                self.wq.append((int(d.m_axi_wdata.value).to_bytes(bb, "little"),
                                int(d.m_axi_wstrb.value), int(d.m_axi_wlast.value)))
            while self.awq and self.wq:
                a0, n, wid = self.awq[0]
                a = a0 + self.wbeat * bb
                data, strb, wlast = self.wq.popleft()
                for b in range(bb):
                    if (strb >> b) & 1:
                        self.mem[(a + b) % len(self.mem)] = data[b]
                self.wresp = max(self.wresp, self.wr_err.get(a, 0))
                self.wbeat += 1
                if wlast:
                    if a0 not in self.b_hang:
                        extra = 0
                        if self.order == "reorder" and self.b_jitter:
                            extra = self.rng.randint(0, self.b_jitter)
                        self.bq.append([self.cycle + self.b_latency + extra, self.wresp, wid])
                    self.awq.popleft()
                    self.wbeat = 0
                    self.wresp = 0
            await RisingEdge(d.clk)
            if self.w_after_aw:
                d.m_axi_wready.value = int(bool(self.awq))
            # read data
            d.m_axi_rvalid.value = 0
            d.m_axi_rlast.value = 0
            burst = self._pick()
            if burst is not None:
                self._send_beat(burst)
            # write response
            d.m_axi_bvalid.value = 0
            k = self._pick_b()
            if k is not None:
                _, resp, bid = self.bq[k]
                if any(o[2] != bid for o in list(self.bq)[:k]):
                    self.b_reordered += 1
                del self.bq[k]
                d.m_axi_bvalid.value = 1
                d.m_axi_bresp.value = resp
                d.m_axi_bid.value = bid

    def _pick(self):
        """The burst that sends this cycle's R beat, or None."""
        heads = [q[0] for q in self.rd_by_id.values()]
        if not heads:
            return None
        if self.order == "in_order":
            if self.cur is not None:
                return self.cur
            oldest = min(heads, key=lambda b: b[0])
            return oldest if oldest[1] <= self.cycle else None
        if self.r_gap and self.rng.random() < self.r_gap:
            return None
        due = [b for b in heads if b[1] <= self.cycle]
        if not due:
            return None
        if any(b is self.cur for b in due) and self.rng.random() < self.stay:
            return self.cur
        return self.rng.choice(due)

    def _send_beat(self, burst):
        d = self.dut
        seq, _, rid, a0, n, k, snap = burst
        if k == 0 and any(q[0][0] < seq and q[0][2] != rid for q in self.rd_by_id.values()):
            self.reordered += 1
        cur = self.cur
        if cur is not None and cur is not burst and 0 < cur[5] < cur[4]:
            self.interleaved += 1
        a = a0 + k * self.bb
        m = a % len(self.mem)
        d.m_axi_rvalid.value = 1
        d.m_axi_rid.value = rid
        if snap is not None:
            d.m_axi_rdata.value = int.from_bytes(snap[k * self.bb:(k + 1) * self.bb], "little")
        else:
            d.m_axi_rdata.value = int.from_bytes(self.mem[m:m + self.bb], "little")
        d.m_axi_rresp.value = self.rd_err.get(a, 0)
        d.m_axi_rlast.value = int(k == n - 1)
        burst[5] += 1
        self.cur = burst
        if k == n - 1:
            q = self.rd_by_id[rid]
            q.popleft()
            if not q:
                del self.rd_by_id[rid]
            self.cur = None

    def _pick_b(self):
        """Index in bq of the write response sent this cycle, or None: in order,
        the oldest when due; reordering, a due one that no older one of its ID
        precedes, chosen at random."""
        if not self.bq:
            return None
        if self.order == "in_order":
            return 0 if self.bq[0][0] <= self.cycle else None
        seen, due = set(), []
        for k, (t, _, bid) in enumerate(self.bq):
            if bid not in seen and t <= self.cycle:
                due.append(k)
            seen.add(bid)
        return self.rng.choice(due) if due else None
