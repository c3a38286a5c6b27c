"""Segmented and fault-only-first loads and stores of the reference model,
written from the programming model chapter (LOAD and STORE classes,
segmented accesses and fault-only-first loads).

Command word fields (LOAD and STORE classes):

- NF - 1 in bits 42:40 (``CMD_NF_LSB``): NF fields per segment, 1 to 8; NF = 1
  is an ordinary access. NF > 1 is legal with unit stride and strided
  accesses only, with ``NF x LMUL <= 8`` and ``VD + NF x LMUL <= 32``.
- FOF in bit 43 (``CMD_FOF``): fault-only-first; legal on a unit-stride LOAD
  only, segmented or not.

Semantics:

- Segment ``i`` starts at ``base + i x stride`` (unit stride: ``stride = NF x
  SEW/8``); field ``f`` of segment ``i`` is at byte ``f x SEW/8`` of the
  segment and is element ``i`` of the register group ``VD + f x LMUL``
  (``SEW`` wide). Addresses wrap at 32 bits.
- A strided segment's start must be a multiple of ``SEW/8`` (then every field
  is aligned); a unit-stride access takes any byte base.
- Faults are per element and reported with the segment index: segments are
  checked in order; in a segment, a misaligned start, then a field byte that
  the MPU does not permit, then (loads) a field byte in a bus beat that
  answers SLVERR or DECERR (the lowest such beat gives the cause), so at one
  segment an access fault wins over a read error and a lower segment wins
  over a higher one.
- Fault-only-first: a fault at segment 0 traps as usual; a fault at segment
  ``i > 0`` (MPU permission, misalignment, SLVERR, DECERR) sets ``VL = i``,
  writes the fields of segments ``0 .. i - 1`` only (segments ``i`` and above
  keep their old values) and completes OK without a trap. The OK response's
  result field is the VL in effect after the command, also when nothing was
  trimmed. An AXI timeout stays a machine check (the testbench applies it,
  OgvModel.machine_check_last).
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

    def segment_fault(self, funct, start, nf, nb, store):
        """Cause of a fault of the segment at start, or None."""
        m = self.m
        if funct == C.LS_STRIDED and start % nb:
            return C.C_MISALIGNED
        for f in range(nf):
            if not m._mpu_ok((start + f * nb) & MASK32, nb, store):
                return C.C_STORE_PERM if store else C.C_LOAD_PERM
        if store:
            return None
        for k in range(nf * nb):
            r = m.mem.rd_error((start + k) & MASK32, 1)
            if r == C.RESP_SLVERR:
                return C.C_LOAD_SLVERR
            if r == C.RESP_DECERR:
                return C.C_LOAD_DECERR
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
        n_ok = vl
        fault = None
        for i, a in enumerate(starts):
            cause = self.segment_fault(funct, a, nf, nb, store)
            if cause is not None:
                n_ok, fault = i, cause
                break
        if fault is not None and not (fof and n_ok > 0):
            return C.ST_TRAP, 0, fault, n_ok, 0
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
            if fault is not None:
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
