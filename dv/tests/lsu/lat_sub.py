"""Fixed-latency AXI4 subordinate for the load-store unit test.

Read bursts are answered in arrival order, the first beat `latency` cycles
after the AR handshake, one beat per cycle; reads and writes of addresses in
the error maps answer with the mapped response code; reads of addresses in
`hang` are accepted and never answered. Writes apply WSTRB to the memory and
answer B `b_latency` cycles after WLAST, except bursts whose address is in
`b_hang`, which are never answered. The memory image repeats across the
address space (an address selects byte address mod its size).
"""

from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge


class LatSub:
    def __init__(self, dut, mem, bb, latency=100, rd_err=None, wr_err=None, hang=None,
                 b_latency=5, b_hang=None):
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
        self.arq = deque()
        self.awq = deque()
        self.bq = deque()
        self.cur = None
        self.wbeat = 0
        self.wresp = 0

    def init(self):
        d = self.dut
        d.m_axi_arready.value = 1
        d.m_axi_awready.value = 1
        d.m_axi_wready.value = 1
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
                self.arq.clear()
                self.awq.clear()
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
                    self.arq.append([self.cycle + self.latency, int(d.m_axi_arid.value), a, n, 0])
            if int(d.m_axi_awvalid.value) and int(d.m_axi_awready.value):
                # a narrow write's strobes are lanes of its whole bus beat
                self.awq.append([int(d.m_axi_awaddr.value) // bb * bb,
                                 int(d.m_axi_awlen.value) + 1])
            if int(d.m_axi_wvalid.value) and int(d.m_axi_wready.value):
                a0, n = self.awq[0]
                a = a0 + self.wbeat * bb
                data = int(d.m_axi_wdata.value).to_bytes(bb, "little")
                strb = int(d.m_axi_wstrb.value)
                for b in range(bb):
                    if (strb >> b) & 1:
                        self.mem[(a + b) % len(self.mem)] = data[b]
                self.wresp = max(self.wresp, self.wr_err.get(a, 0))
                self.wbeat += 1
                if int(d.m_axi_wlast.value):
                    if a0 not in self.b_hang:
                        self.bq.append([self.cycle + self.b_latency, self.wresp])
                    self.awq.popleft()
                    self.wbeat = 0
                    self.wresp = 0
            await RisingEdge(d.clk)
            # read data
            d.m_axi_rvalid.value = 0
            d.m_axi_rlast.value = 0
            if self.cur is None and self.arq and self.arq[0][0] <= self.cycle:
                self.cur = self.arq.popleft()
            if self.cur is not None:
                _, rid, a0, n, k = self.cur
                a = a0 + k * bb
                d.m_axi_rvalid.value = 1
                d.m_axi_rid.value = rid
                m = a % len(self.mem)
                d.m_axi_rdata.value = int.from_bytes(self.mem[m:m + bb], "little")
                d.m_axi_rresp.value = self.rd_err.get(a, 0)
                d.m_axi_rlast.value = int(k == n - 1)
                self.cur[4] += 1
                if k == n - 1:
                    self.cur = None
            # write response
            d.m_axi_bvalid.value = 0
            if self.bq and self.bq[0][0] <= self.cycle:
                _, resp = self.bq.popleft()
                d.m_axi_bvalid.value = 1
                d.m_axi_bresp.value = resp
