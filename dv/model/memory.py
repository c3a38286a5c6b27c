"""Byte-addressed memory image of the model, with the test's AXI error maps.

Addresses wrap at the image size, as the testbench memory does. Error maps are
keyed by the bus-beat-aligned address of a failing AXI data beat.
"""

from . import consts as C


class MemImage:
    def __init__(self, size, beat_bytes):
        self.size = size
        self.beat_bytes = beat_bytes
        self.data = bytearray(size)
        self.rd_err = {}  # beat address -> RESP_SLVERR / RESP_DECERR
        self.wr_err = {}
        self.unspecified = set()  # byte addresses whose contents are unspecified
        self.writer = {}  # byte address -> sequence number of the last store to it

    def beat_of(self, addr):
        return (addr % self.size) // self.beat_bytes * self.beat_bytes

    def read(self, addr, n):
        return bytes(self.data[(addr + k) % self.size] for k in range(n))

    def write(self, addr, payload):
        if addr + len(payload) <= self.size:
            self.data[addr:addr + len(payload)] = payload
            return
        for k, b in enumerate(payload):
            self.data[(addr + k) % self.size] = b

    def rd_error(self, addr, n):
        """AXI read response of the worst beat covering [addr, addr+n), or OKAY."""
        for k in range(n):
            r = self.rd_err.get(self.beat_of(addr + k))
            if r:
                return r
        return C.RESP_OKAY

    def wr_error(self, addr, n):
        for k in range(n):
            r = self.wr_err.get(self.beat_of(addr + k))
            if r:
                return r
        return C.RESP_OKAY

    def mark_unspecified(self, addr, n):
        for k in range(n):
            self.unspecified.add((addr + k) % self.size)

    def note_writer(self, addr, n, seq):
        """Remember which command wrote [addr, addr+n) last (diagnostics)."""
        for k in range(n):
            self.writer[(addr + k) % self.size] = seq
