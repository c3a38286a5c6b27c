"""AXI4 write side of the testbench memory: the package's AxiRamWrite with
SLVERR/DECERR write responses for bursts that touch chosen bus beats.

The AW of each burst is recorded as it is received; when the package sends the
burst's B, its bresp is replaced by the error of the first failing beat of that
burst, if any. Data of a failing burst is still written (the specification
leaves it unspecified)."""

from collections import deque

from cocotbext.axi import AxiRamWrite
from cocotbext.axi.constants import AxiResp


class OgvAxiRamWrite(AxiRamWrite):
    def __init__(self, bus, clock, reset, size, mem):
        self.err_map = {}
        self.protocol_errors = []
        self.bursts = 0
        self._aw_log = deque()
        super().__init__(bus, clock, reset, reset_active_level=False, size=size, mem=mem)
        recv = self.aw_channel.recv
        send = self.b_channel.send

        async def aw_recv():
            aw = await recv()
            self._aw_log.append(aw)
            return aw

        async def b_send(b):
            aw = self._aw_log.popleft()
            resp = self._burst_resp(aw)
            if resp != AxiResp.OKAY:
                b.bresp = resp
            await send(b)

        self.aw_channel.recv = aw_recv
        self.b_channel.send = b_send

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

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self._aw_log.clear()
