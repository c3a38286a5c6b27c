"""VRF backdoor of the top-level tests: reads and flips the stored 72-bit lane
words of the register file through the simulator, so that a test can plant a
single-bit or double-bit error in any word (any register, beat and lane) and
later see whether the stored word was rewritten.

Organisation (register file chapter, Organisation): slot s = reg x BPR +
beat lives in bank s % 2 at word address s / 2; each bank holds one RAM per
lane of 72-bit words (data in bits 63..0, check bits in 71..64). The RAM is a
flop array (``g_flop.mem_q``) in the edge-inference configuration and, in the
safety-monitor configuration, NREAD + 1 copies of a 1R1W macro written
together (``g_macro.g_copy[p].u_macro``), each word split over the columns of
the macro shape (``g_row[r].g_col[c].u_shape.<shape>.u_rf.u_model.mem_q``). A
flip is applied to every copy, so every read port sees the same word.

The flip is a read-modify-write of the stored word between two clock edges;
the caller plants it while no instruction writes that word (the unit idle),
as a particle strike would land between writes."""

from cocotb.triggers import ReadOnly, RisingEdge, Timer

WORD_W = 72
DATA_W = 64


def _sub(obj, name, idx=None):
    """Child scope name (or name[idx] of a generate array) of a handle."""
    h = getattr(obj, name)
    return h if idx is None else h[idx]


def _has(obj, name):
    try:
        getattr(obj, name)
        return True
    except AttributeError:
        return False


class _Cell:
    """One storage array, the bit range of the 72-bit word it holds (from
    lsb, width bits) and, for a macro row, its row index and depth (0: the
    array holds every word)."""

    def __init__(self, mem, lsb, width, row=0, depth=0):
        self.mem = mem
        self.lsb = lsb
        self.width = width
        self.row = row
        self.depth = depth


class OgvVrfBackdoor:
    def __init__(self, dut, geom):
        self.dut = dut
        self.g = geom
        self.bpr = geom.vlen // (64 * geom.nlanes)
        self.nslot = 32 * self.bpr
        self.cells = {}  # (bank, lane) -> list of copies, each a list of _Cell
        vrf = dut.u_vrf
        for b in range(2):
            bank = _sub(_sub(vrf, "g_bank", b), "u_bank")
            for ln in range(geom.nlanes):
                ram = _sub(_sub(bank, "g_lane", ln), "u_ram")
                self.cells[(b, ln)] = self._copies(ram)

    def _copies(self, ram):
        if _has(ram, "g_flop"):
            return [[_Cell(ram.g_flop.mem_q, 0, WORD_W)]]
        copies = []
        gm = ram.g_macro
        p = 0
        while True:
            try:
                mac = _sub(_sub(gm, "g_copy", p), "u_macro")
            except (AttributeError, IndexError, KeyError):
                break
            cells = []
            r = 0
            while True:
                try:
                    row = _sub(mac, "g_row", r)
                except (AttributeError, IndexError, KeyError):
                    break
                c = 0
                lsb = 0
                while True:
                    try:
                        shp = _sub(_sub(row, "g_col", c), "u_shape")
                    except (AttributeError, IndexError, KeyError):
                        break
                    mem = None
                    for name in ("g_32x46", "g_64x64", "g_128x64"):
                        if _has(shp, name):
                            mem = getattr(shp, name).u_rf.u_model.mem_q
                            break
                    if mem is None:
                        raise AttributeError("VRF backdoor: macro shape model not found")
                    width = len(mem[0])
                    depth = len(mem)
                    cells.append(_Cell(mem, lsb, width, row=r, depth=depth))
                    lsb += width
                    c += 1
                r += 1
            copies.append(cells)
            p += 1
        if not copies:
            raise AttributeError("VRF backdoor: neither a flop array nor macro copies found")
        return copies

    def _locate(self, slot):
        if not 0 <= slot < self.nslot:
            raise ValueError(f"slot {slot} outside 0..{self.nslot - 1}")
        return slot % 2, slot // 2

    @staticmethod
    def _read_copy(cells, addr):
        word = 0
        for cell in cells:
            if cell.depth and addr // cell.depth != cell.row:
                continue
            a = addr % cell.depth if cell.depth else addr
            v = cell.mem[a].value
            if not v.is_resolvable:
                return None
            part = int(v) & ((1 << cell.width) - 1)
            word |= part << cell.lsb
        return word & ((1 << WORD_W) - 1)

    @staticmethod
    def _write_copy(cells, addr, word):
        for cell in cells:
            if cell.depth and addr // cell.depth != cell.row:
                continue
            a = addr % cell.depth if cell.depth else addr
            old = cell.mem[a].value
            old = int(old) if old.is_resolvable else 0
            keep = min(cell.width, max(0, WORD_W - cell.lsb))  # bits of the word held here
            m = (1 << keep) - 1
            cell.mem[a].value = (old & ~m) | ((word >> cell.lsb) & m)

    def peek(self, slot, lane):
        """The stored 72-bit word of (slot, lane) (copy 0), or None when unknown."""
        b, addr = self._locate(slot)
        return self._read_copy(self.cells[(b, lane)][0], addr)

    def copies_agree(self, slot, lane):
        b, addr = self._locate(slot)
        words = [self._read_copy(c, addr) for c in self.cells[(b, lane)]]
        return all(w == words[0] for w in words)

    async def flip(self, slot, lane, mask):
        """XOR mask (72 bits) into the stored word of (slot, lane) in every
        copy, between two rising edges of clk. Returns (old, new) word."""
        b, addr = self._locate(slot)
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        old = self._read_copy(self.cells[(b, lane)][0], addr)
        if old is None:
            raise ValueError(f"slot {slot} lane {lane}: stored word not known")
        await Timer(1, unit="ps")  # leave the read-only phase, before the next edge
        new = old ^ mask
        for cells in self.cells[(b, lane)]:
            self._write_copy(cells, addr, new)
        await RisingEdge(self.dut.clk)
        return old, new
