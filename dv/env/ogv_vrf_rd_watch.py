"""VRF read watch: samples, every core clock cycle, the register file's
instruction read ports of the top level (register file chapter, Ports and
Timing): the FMA operand ports ``fma_rd[3p+k]`` (granted whenever they
request) and the shared ports ``sh_rd[k]`` (0 store data, 1 load merge, 2
divide, 3 misc and convert; a read is a cycle with ``req`` and ``gnt``),
with the slot read (register beat, slot = reg x BPR + beat) and the
per-lane ``ue`` the port returns in the next cycle (C1), and the cycles of
the top level's ECC_UE fault report (``ecc_ue.valid``). The ECC report
tests use it to confirm the reads their scenarios need (a read of the
damaged word after a save and before the flush, no read between two
restores) and to log how often one instruction read the damaged word.
Counts restart with clear()."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

SH_NAMES = ("store", "load", "div", "misc")  # shared clients, register file chapter, Ports


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


def _int(sig):
    v = sig.value
    return int(v) if v.is_resolvable else 0


class OgvVrfRdWatch(uvm_component):
    def __init__(self, name, parent, dut, cfg):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.missing = None
        self.clear()

    def clear(self):
        self.reads = []       # (cycle of the request, port name, slot, ue lane mask)
        self.ue_reports = []  # cycles with ecc_ue.valid
        self._pend = []       # reads requested in the previous cycle: (index, port)

    def _ports(self):
        d = self.dut
        ports = [(f"fma{i // 3}.{('vs1', 'vs2', 'vd')[i % 3]}", d.fma_rd[i], True)
                 for i in range(3 * self.cfg.geom.nfma)]
        ports += [(f"sh.{n}", d.sh_rd[k], False) for k, n in enumerate(SH_NAMES)]
        for _, p, _ in ports:
            p.req, p.gnt, p.slot, p.ue  # noqa: B018 (visibility)
        d.ecc_ue.valid  # noqa: B018
        return ports

    async def run_phase(self):
        d = self.dut
        try:
            ports = self._ports()
        except (AttributeError, IndexError) as exc:
            self.missing = str(exc)
            return
        rep = d.ecc_ue.valid
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if not _hi(d.rst_ni):
                self._pend = []
                continue
            for k, p in self._pend:
                cyc, name, slot, _ = self.reads[k]
                self.reads[k] = (cyc, name, slot, _int(p.ue))
            self._pend = []
            for name, p, always in ports:
                if _hi(p.req) and (always or _hi(p.gnt)):
                    self._pend.append((len(self.reads), p))
                    self.reads.append((c, name, _int(p.slot), 0))
            if _hi(rep):
                self.ue_reports.append(c)

    # ------------------------------------------------------------------ queries
    def reads_of(self, slot, lane=None, lo=0, hi=None):
        """Reads (cycle, port, slot, ue) of slot in cycles [lo, hi]; with lane,
        only those that returned that lane word uncorrectable."""
        return [r for r in self.reads
                if r[2] == slot and r[0] >= lo and (hi is None or r[0] <= hi)
                and (lane is None or r[3] >> lane & 1)]
