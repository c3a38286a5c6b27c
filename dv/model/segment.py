"""Segmented and fault-only-first loads and stores of the reference model,
written from the programming model chapter (LOAD and STORE fields in bits
47:40, Segmented accesses, Fault-only-first loads).

Command word fields (LOAD and STORE classes):

- NF in bits 42:40: fields per segment minus one (0: not segmented). NF > 0
  is legal with unit stride and strided accesses only, with ``n x LMUL <=
  8`` and ``VD + n x LMUL <= 32`` (``n = NF + 1``).
- FOF in bit 43: fault-only-first; legal on a unit-stride LOAD only,
  segmented or not. Bits 47:44 are reserved.

Semantics:

- Segment ``i`` starts at ``base + i x stride`` (unit stride: ``stride = n x
  SEW/8``, the segments packed); field ``f`` is at byte ``f x SEW/8`` of the
  segment and is element ``i`` of the register group ``VD + f x LMUL``.
  Element ``e = i x n + f`` is the access's element in memory order.
  Addresses wrap at 32 bits.
- Faults: the rules of any load or store per element, in element order
  ``e`` (misaligned strided address, then a byte the MPU does not permit,
  then, for loads, a byte in a bus beat that answers SLVERR or DECERR); the
  reported ELEM is the segment ``floor(e / n)`` of the lowest faulting
  element, the cause is that element's.
- Fault-only-first (unit stride): the fault position is the first bus beat
  of the access's bytes that holds a byte the MPU does not permit or whose
  read answers SLVERR or DECERR; ``e`` is the lowest element with a byte in
  that beat and ``i = floor(e / n)``. ``i = 0``: the load traps as any load
  (the per-element rule above). ``i > 0``: no trap; segments ``0 .. i - 1``
  are written, the other elements keep their old values, ``VL`` becomes
  ``i``, and the OK response carries ``i`` in RESULT. Without a fault the
  OK response carries the unchanged VL; ``VL = 0`` reads nothing (RESULT 0).
  An AXI timeout stays a machine check (the testbench applies it,
  OgvModel.machine_check_last, which restores the VL as well).
- Stores write the segments in segment order and the fields of a segment in
  field order, so where segments overlap (a zero stride, a stride below the
  segment size) the higher segment's byte is the one left in memory.
"""

from . import consts as C
from .encode import Rsp

NF_LSB = 40
NF_BITS = 3
FOF_BIT = 43
MASK32 = 0xFFFFFFFF


def nf_of(w):
    """NF of a command word (1 to 8)."""
    return ((w >> NF_LSB) & ((1 << NF_BITS) - 1)) + 1


def fof_of(w):
    return (w >> FOF_BIT) & 1


def applies(w):
    """True when a LOAD or STORE word is segmented or fault-only-first."""
    return nf_of(w) > 1 or fof_of(w) == 1


class SegAccess:
    """One segmented or fault-only-first access, executed on an OgvModel."""

    def __init__(self, model):
        self.m = model

    @staticmethod
    def illegal(store, funct, nf, fof, vd, lmul):
        """Reason a segmented or fault-only-first access is illegal, or None."""
        if nf > 1 and funct not in (C.LS_UNIT, C.LS_STRIDED):
            return f"NF {nf} with function {funct}"
        if nf * lmul > 8:
            return f"NF {nf} x LMUL {lmul} above 8 registers"
        if vd + nf * lmul > 32:
            return f"v{vd} + NF {nf} x LMUL {lmul} past v31"
        if fof and (store or funct != C.LS_UNIT):
            return "fault-only-first on a store or a non-unit-stride access"
        return None

    @staticmethod
    def segment_starts(funct, base, stride, nf, nb, vl):
        """Start address of every segment, wrapped at 32 bits."""
        step = nf * nb if funct == C.LS_UNIT else stride
        return [(base + i * step) & MASK32 for i in range(vl)]

    def element_fault(self, funct, addr, nb, store):
        """Cause of a fault of the element at addr, or None (the order of the
        programming model: misaligned, MPU permission, read error)."""
        m = self.m
        if funct == C.LS_STRIDED and addr % nb:
            return C.C_MISALIGNED
        if not m._mpu_ok(addr, nb, store):
            return C.C_STORE_PERM if store else C.C_LOAD_PERM
        if not store:
            r = m.mem.rd_error(addr, nb)
            if r == C.RESP_SLVERR:
                return C.C_LOAD_SLVERR
            if r == C.RESP_DECERR:
                return C.C_LOAD_DECERR
        return None

    def lowest_fault(self, funct, starts, nf, nb, store):
        """(segment, cause) of the lowest faulting element, or None."""
        for i, a in enumerate(starts):
            for f in range(nf):
                cause = self.element_fault(funct, (a + f * nb) & MASK32, nb, store)
                if cause is not None:
                    return i, cause
        return None

    def fof_position(self, base, nbytes, nf, nb):
        """Segment of the fault position of a fault-only-first load of nbytes
        at base, or None: the first bus beat of the access that holds a byte
        the MPU does not permit or whose read answers an error."""
        m = self.m
        bb = m.g.beat_bytes
        off = base % bb
        nbus = (off + nbytes - 1) // bb + 1 if nbytes else 0
        for k in range(nbus):
            lo = max(0, k * bb - off)            # first access byte in beat k
            hi = min(nbytes, (k + 1) * bb - off)  # past the last one
            beat = (base - off + k * bb) & MASK32
            bad = m.mem.rd_error(beat, 1) != C.RESP_OKAY
            if not bad:
                bad = not m._mpu_ok((base + lo) & MASK32, hi - lo, False)
            if bad:
                return (lo // nb) // nf
        return None

    def run(self, w, funct, base, stride, out, htag, seq):
        """Execute the access; returns (status, flags, cause, element, result).
        The caller has checked class, frame, FMT, VD alignment, base and
        illegal() before."""
        m = self.m
        store = (w & 0xF) == C.CLS_STORE
        nf, fof = nf_of(w), fof_of(w)
        vd = (w >> 10) & 0x1F
        sew, lmul, vl = m.sew, m.lmul, m.vl
        nb = sew // 8
        groups = [vd + f * lmul for f in range(nf)]
        out.kind = (f"{'STORE' if store else 'LOAD'}.{['UNIT', 'STRIDED'][funct]}"
                    f" NF={nf}{' FOF' if fof else ''}")
        if store and m._reads_ue([(g, vl, sew) for g in groups]):
            out.kind += " ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        starts = self.segment_starts(funct, base, stride, nf, nb, vl)
        n_ok, trim = vl, None
        if fof:
            trim = self.fof_position(base, vl * nf * nb, nf, nb)
        if trim is not None and trim > 0:
            n_ok = trim
        else:
            fault = self.lowest_fault(funct, starts, nf, nb, store)
            if fault is not None:
                return C.ST_TRAP, 0, fault[1], fault[0], 0
        # one tail merge per field group, at the (trimmed) field length: an
        # uncorrectable old value in any of them makes the load MCHECK
        # (load-store unit chapter, Segmented and fault-only-first accesses)
        if not store and any(m._merge_reads_ue(g, n_ok, sew, "LOAD") for g in groups):
            out.kind += " merge ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        if store:
            self._store(groups, starts, nb, htag, seq, out)
            return C.ST_OK, 0, 0, 0, 0
        for f, g in enumerate(groups):
            for i in range(n_ok):
                v = int.from_bytes(m.mem.read((starts[i] + f * nb) & MASK32, nb), "little")
                m.set_elem(m.vrf, g, i, sew, v)
            m._written(g, n_ok, sew)
            m._specify(g, n_ok, sew)
        if fof:
            if trim is not None:
                out.kind += f" trimmed at {n_ok}"
            m.vl = n_ok
            return C.ST_OK, 0, 0, 0, m.vl
        return C.ST_OK, 0, 0, 0, 0

    def _store(self, groups, starts, nb, htag, seq, out):
        m = self.m
        sew = 8 * nb
        rb = m.g.vreg_bytes
        err = C.RESP_OKAY
        written = []
        for i, a in enumerate(starts):
            for f, g in enumerate(groups):
                fa = (a + f * nb) & MASK32
                m.mem.write(fa, m.get_elem(g, i, sew).to_bytes(nb, "little"))
                m.mem.note_writer(fa, nb, seq)
                off = g * rb + i * nb
                for k in range(nb):
                    if off + k in m.vrf_unspec:
                        m.mem.mark_unspecified(fa + k, 1)
                    else:
                        m.mem.unspecified.discard((fa + k) % m.mem.size)
                e = m.mem.wr_error(fa, nb)
                if e and not err:
                    err = e
                written.append(fa)
        if err:
            for fa in written:
                m.mem.mark_unspecified(fa, nb)
            cause = C.C_STORE_SLVERR if err == C.RESP_SLVERR else C.C_STORE_DECERR
            out.bus_errors.append(Rsp(status=C.ST_BUS_ERROR, cause=cause, htag=htag, seq=seq))
