"""Transaction-level reference model of Ogive-VFU, written from the programming
model chapter of the specification.

Instruction-accurate, not cycle-accurate: execute() takes one command frame in
program order and returns the expected in-order response (None when an OK is
suppressed) and any asynchronous BUS_ERROR responses, and updates the
architectural state (VRF, vector configuration, rounding mode, trap enables,
accrued flags, trapped state, sequence counter) and the memory image.

Traps and machine checks (programming model, traps and machine checks):

- TRAP: the trapping instruction and every younger one leave no trace (the
  history-buffer rollback restores every destination beat they wrote), so the
  model simply does not write their results.
- A trapping FMA, DIV or MISC instruction whose destination beats hold an
  uncorrectable word (the old word it overwrote, or a word of a written beat
  that it left unwritten, saved with its check bits) completes MCHECK with
  cause ECC_UE and the trap's flags and element: the restore finds the word
  (_restore_finds_ue).
- A writer whose merge read of its partial last destination beat finds an
  uncorrectable word completes MCHECK with cause ECC_UE, zero flags and
  element 0, before any trap; which words each unit reads is in
  _merge_reads_ue (MISC: a lane word that keeps old bytes; FMA: any lane word
  of the beat; DIV: any lane word of the beat when one is partly active;
  LOAD, each field group of a segmented one: the partly active lane word).
  A reduction reads the old vd beat 0 as an operand.
- A trap's restore also writes back the beats that younger (flushed)
  writers wrote before the flush, with the old values they saved. Whether a
  younger writer wrote before the flush is timing that only the testbench
  knows: flushed_writes_saved() states it for given younger commands, and
  the trap becomes MCHECK with cause ECC_UE (the trap's flags and element)
  when a saved old value holds an uncorrectable word.
- The model does not count safety-manager reports.
- MCHECK: the machine-checked instruction's destination is unspecified; the
  younger instructions flushed behind it (until CLRTRAP) leave no trace, as
  behind a trap (commit chapter, Machine checks: the history buffer restores
  their writes). The model keeps the set of unspecified VRF bytes
  (``vrf_unspec``): a store of such bytes marks the memory bytes unspecified
  (the scoreboard's memory comparison skips them), a load or an instruction
  that writes an element makes its bytes specified again, and an instruction
  that reads an unspecified operand byte is counted in ``unspec_reads`` (its
  results and flags cannot be predicted: a test defect the scoreboard
  reports).
- A machine check whose timing only the testbench knows (watchdog, AXI
  timeout) is applied after the fact by machine_check_last(): the youngest
  command's effects are undone, it completes MCHECK with the cause, and its
  destination becomes unspecified. When the test arranges the machine check
  in advance (a read burst the memory never answers, a stall longer than the
  watchdog limit), expect_mcheck() makes the next command that is not
  FLUSHED complete MCHECK with the cause instead of executing.
"""

from dataclasses import dataclass, field, replace

from . import consts as C
from . import fparith as F
from .div_class import DivClass
from .encode import Rsp
from .memory import MemImage
from .misc_class import F8_FIELDS, F8Fields, MiscClass
from . import segment as SEG
from .segment import SegAccess
from . import reduce as R
from . import fp8 as F8

MASK64 = (1 << 64) - 1
ALL_UNITS = frozenset({"FMA", "DIV", "MISC", "LOAD", "STORE"})
ALL_LS = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})
FDOT4 = 16  # FMA function: d = d + dot4(a, b), FP8 sources, FP32 accumulator
F8A_BIT, F8B_BIT = 44, 45  # FP8 formats of a and b (0 E4M3, 1 E5M2)


@dataclass
class Geometry:
    nlanes: int
    vlen: int
    nfma: int
    nrd_out: int
    nwr_out: int
    cmdq_depth: int  # command queue entries
    cq_depth: int    # completion queue entries

    @property
    def beat_bytes(self):
        return 8 * self.nlanes

    @property
    def vreg_bytes(self):
        return self.vlen // 8

    @staticmethod
    def of_config(config_id):
        if config_id == 1:
            return Geometry(nlanes=1, vlen=128, nfma=1, nrd_out=4, nwr_out=2, cmdq_depth=4,
                            cq_depth=4)
        return Geometry(nlanes=4, vlen=512, nfma=2, nrd_out=16, nwr_out=8, cmdq_depth=16,
                        cq_depth=16)


@dataclass
class MpuRegion:
    base: int
    limit: int
    rd: bool
    wr: bool


@dataclass
class Outcome:
    """What one command produces."""
    rsp: Rsp = None                               # in-order response, None if suppressed
    bus_errors: list = field(default_factory=list)  # asynchronous BUS_ERROR responses
    kind: str = ""                                # short description for logs
    fma_elems: int = 0                            # FP operations executed (for throughput)


class Illegal(Exception):
    pass


def _bits(w, lo, hi):
    return (w >> lo) & ((1 << (hi - lo + 1)) - 1)


def scalar_beats(w):
    """Scalar beats the command word calls for, or None when CLASS/FUNCT is not listed."""
    cls, funct, vscal = w & 0xF, (w >> 4) & 0x3F, (w >> 30) & 1
    if cls == C.CLS_CFG:
        return 0 if funct <= C.CLRFLAGS else None
    if cls == C.CLS_FMA:
        if R.is_reduction(cls, funct):
            return vscal  # VSCALAR is illegal on a reduction (reduce.execute)
        return vscal if funct <= C.NMSUB or funct == FDOT4 else None
    if cls == C.CLS_DIV:
        return DivClass.scalar_beats(funct, vscal)
    if cls == C.CLS_MISC:
        return MiscClass.scalar_beats(funct, vscal)
    if cls in (C.CLS_LOAD, C.CLS_STORE):
        if funct in (C.LS_UNIT, C.LS_INDEXED):
            return 1
        return 2 if funct == C.LS_STRIDED else None
    return None


class OgvModel:
    def __init__(self, geom, mem: MemImage, units=ALL_UNITS, ls_functs=ALL_LS,
                 ls_check_fmt=True):
        self.g = geom
        self.mem = mem
        self.units = frozenset(units)
        self.ls_functs = frozenset(ls_functs)
        self.ls_check_fmt = ls_check_fmt
        self.mpu = []  # list of MpuRegion (enabled regions only)
        self.reset()

    # ------------------------------------------------------------------ state
    def reset(self):
        self.vrf = bytearray(32 * self.g.vreg_bytes)
        self.vl = 0
        self.sew = 32
        self.lmul = 1
        self.dyn_rm = C.RNE
        self.trap_en = 0
        self.accrued = 0
        self.trapped = False
        self.seq = 0
        self.irq_events = 0
        self.ue_words = set()  # (reg, beat, lane) words holding an uncorrectable error
        self.vrf_unspec = set()  # VRF byte offsets whose contents are unspecified
        self.unspec_reads = []  # (seq, note) of commands that read unspecified bytes
        self._last = None  # state before the youngest command (machine_check_last)
        self.forced_mcheck = None  # cause the next executed command completes MCHECK with
        self.residue_next = set()  # k: the k-th next FMA instruction has a residue error
        self.lc_next = set()  # k: the k-th next FMA instruction has a lane-compare mismatch
        self._trap = None  # (response, frame, state) of the last TRAP while trapped
        self._flushed = []  # (seq, frame) of the commands flushed behind that trap
        self._saved = None  # (register, beat) pairs written, while replaying (None: not)

    def vlmax(self, sew=None, lmul=None):
        return (lmul or self.lmul) * self.g.vlen // (sew or self.sew)

    def reg_bytes(self, reg, nregs):
        b = self.g.vreg_bytes
        return self.vrf[reg * b:(reg + nregs) * b]

    def get_elem(self, reg, i, width):
        nb = width // 8
        off = reg * self.g.vreg_bytes + i * nb
        return int.from_bytes(self.vrf[off:off + nb], "little")

    def set_elem(self, vrf, reg, i, width, val):
        nb = width // 8
        off = reg * self.g.vreg_bytes + i * nb
        vrf[off:off + nb] = (val & ((1 << width) - 1)).to_bytes(nb, "little")

    # ------------------------------------------------------------------ VRF ECC
    def inject_ecc_ue(self, reg, beat, lane):
        """The stored lane word `lane` of beat `beat` of register `reg` holds an
        uncorrectable error: every later instruction that reads that beat as an
        operand completes as MCHECK with cause ECC_UE (element 0: not known), until
        the word is written again. A corrected (single-bit) error changes nothing
        architectural and needs no call."""
        self.ue_words.add((reg, beat, lane))

    def inject_residue(self, nth=0):
        """A residue checker will mismatch on a beat of the nth next FMA instruction
        that executes (0: the next one): it completes as MCHECK with cause RESIDUE,
        no flags, element 0; its destination is unspecified (the caller rewrites
        it before comparing registers) and the unit traps. Which instruction a
        hardware injection reaches is the caller's knowledge (pipe and lane)."""
        self.residue_next.add(nth)

    def inject_lane_cmp(self, nth=0):
        """The lane-compare diagnostic will see the pair copies differ on a beat
        of the nth next FMA instruction that executes (0: the next one): it
        completes as MCHECK with cause LANE_CMP (after ECC_UE and RESIDUE), no
        flags, element 0; its destination is unspecified (the caller rewrites
        it before comparing registers) and the unit traps."""
        self.lc_next.add(nth)

    def _take_lc(self):
        """An FMA instruction executes: True when it is the mismatching one."""
        if not self.lc_next:
            return False
        hit = 0 in self.lc_next
        self.lc_next = {k - 1 for k in self.lc_next if k > 0}
        return hit

    def _take_residue(self):
        """An FMA instruction executes: True when it is the one with the error."""
        if not self.residue_next:
            return False
        hit = 0 in self.residue_next
        self.residue_next = {k - 1 for k in self.residue_next if k > 0}
        return hit

    def _group_beats(self, reg, nelem, width):
        """(register, beat) pairs holding elements [0, nelem) of width bits of
        the group starting at reg."""
        bb, rb = self.g.beat_bytes, self.g.vreg_bytes
        nbytes = nelem * width // 8
        return {(reg + off // rb, (off % rb) // bb) for off in range(0, nbytes, bb)} | (
            {(reg + (nbytes - 1) // rb, ((nbytes - 1) % rb) // bb)} if nbytes else set())

    def _reads_ue(self, groups):
        """True when an operand beat of groups [(reg, nelem, width)] holds an
        uncorrectable word."""
        if not self.ue_words:
            return False
        beats = set()
        for reg, nelem, width in groups:
            beats |= self._group_beats(reg, nelem, width)
        return any((r, b) in beats for r, b, _ in self.ue_words)

    def _merge_reads_ue(self, reg, nelem, width, unit):
        """True when the merge read of the partial last beat of a destination
        group at reg with elements [0, nelem) of width bits finds an
        uncorrectable word that makes the writer unit MCHECK with cause
        ECC_UE (programming model, Element layout and Machine checks: a
        partial beat is merged with the old destination word before ECC
        encoding, and a damaged word is never written back under new check
        bits). Which words count is the unit's (unit chapters):

        - MISC: a damaged lane word of that beat that keeps old bytes (wholly
          at or above VL, or partly active); a lane word the beat writes
          whole keeps nothing old (misc and convert pipe chapter, Element
          index and flags).
        - FMA: any damaged lane word of that beat: a partial beat always
          reads the old destination on its operand port (FMA pipe chapter,
          Tail merge), and an uncorrectable error in a lane word of a read
          beat with an active element is a machine check (Completion).
        - DIV: the old destination beat is read only when a lane word of it
          is partly active, and an uncorrectable old-value read (any lane
          word of that beat) is a machine check (divide and square root
          chapter, Overlapped schedule and Completion, traps and machine
          checks); with no partly active lane word nothing is read, and lane
          words wholly past VL are not written.
        - LOAD: only the partly active lane word (the one holding the
          access's last byte, partly below the length) is read and merged
          (load-store unit chapter, Loads: the VRF write stage); lanes with no
          byte below the length are not enabled.

        Beats past the last one are not written (a damaged word there stays
        damaged for its next reader)."""
        if not self.ue_words or not nelem:
            return False
        bb, rb = self.g.beat_bytes, self.g.vreg_bytes
        nbytes = nelem * width // 8
        if nbytes % bb == 0:
            return False  # no partial beat: nothing merged
        end = reg * rb + nbytes  # first byte of the group that is kept
        beat_lo = end - nbytes % bb
        part = end - end % 8 if end % 8 else None  # the partly active lane word
        if unit in ("DIV", "LOAD") and part is None:
            return False  # no partly active lane word: no old-value read
        for r, b, ln in self.ue_words:
            lo = r * rb + b * bb + 8 * ln
            if not beat_lo <= lo < beat_lo + bb:
                continue
            if (unit == "MISC" and lo + 8 > end or unit in ("FMA", "DIV")
                    or unit == "LOAD" and lo == part):
                return True
        return False

    def _restore_finds_ue(self, reg, nelem, width):
        """True when a beat that elements [0, nelem) of width bits of the
        group at reg touch holds an uncorrectable word: a trapping writer has
        written (and saved) every such beat before it completes, so the
        restore finds the word and the trap becomes MCHECK with cause ECC_UE,
        the trap's flags and element (programming model, Instruction
        semantics, exceptions and traps; commit chapter, History buffer)."""
        return bool(self.ue_words) and any(
            (r, b) in self._group_beats(reg, nelem, width) for r, b, _ in self.ue_words)

    def _written(self, reg, nelem, width):
        """Forget uncorrectable words wholly rewritten by elements [0, nelem)."""
        if self._saved is not None:
            self._saved |= self._group_beats(reg, nelem, width)
        if not self.ue_words:
            return
        bb, rb = self.g.beat_bytes, self.g.vreg_bytes
        end = reg * rb + nelem * width // 8
        self.ue_words = {(r, b, ln) for r, b, ln in self.ue_words
                         if not (reg * rb <= r * rb + b * bb + 8 * ln
                                 and r * rb + b * bb + 8 * ln + 8 <= end)}

    # ------------------------------------------------------------------ entry
    def execute(self, frame):
        """Execute one command frame (list of 64-bit words) in program order."""
        w = frame[0]
        seq = self.seq
        self._last = (seq, frame, bytearray(self.vrf), self.accrued, set(self.vrf_unspec),
                      set(self.ue_words), self.trapped)
        self._last_vl = self.vl  # a fault-only-first load may change VL
        self.seq = (self.seq + 1) & 0xFFFF
        htag = _bits(w, 48, 63)
        supp = _bits(w, 32, 32)
        if _bits(w, 33, 33):
            self.irq_events += 1
        out = Outcome()

        def rsp(status, flags=0, cause=0, elem=0, result=0):
            return Rsp(status=status, flags=flags, cause=cause, htag=htag, elem=elem,
                       seq=seq, result=result)

        if self.trapped:
            if self._is_legal_clrtrap(frame):
                self.trapped = False
                self._trap, self._flushed = None, []
                out.kind = "CLRTRAP"
                out.rsp = None if supp else rsp(C.ST_OK)
            else:
                out.kind = "FLUSHED"
                out.rsp = rsp(C.ST_FLUSHED)  # no register or memory write (restored)
                self._flushed.append((seq, frame))
            return out
        if self.forced_mcheck is not None:
            cause, self.forced_mcheck = self.forced_mcheck, None
            out.kind = f"MCHECK({cause}, arranged by the test)"
            self.trapped = True
            self._unspecify_dest(frame)
            out.rsp = rsp(C.ST_MCHECK, cause=cause)
            return out
        try:
            status, flags, cause, elem, result = self._dispatch(frame, out, htag, seq)
        except Illegal as e:
            out.kind = f"ILLEGAL({e})"
            self.trapped = True
            out.rsp = rsp(C.ST_TRAP, cause=C.C_ILLEGAL)
            self._note_trap(out.rsp, frame)
            return out
        if status == C.ST_OK:
            out.rsp = None if supp else rsp(C.ST_OK, flags, 0, 0, result)
        else:
            self.trapped = True
            out.rsp = rsp(status, flags, cause, elem)
            if status == C.ST_MCHECK:
                self._unspecify_dest(frame)
            else:
                self._note_trap(out.rsp, frame)
        return out

    # ------------------------------------------------------------------ trap restore
    def _note_trap(self, rsp, frame):
        """A command trapped: keep its response and the state its younger
        commands see (the restore's target) for flushed_writes_saved()."""
        state = dict(self.__dict__)
        state.update(vrf=bytearray(self.vrf), ue_words=set(self.ue_words),
                     vrf_unspec=set(self.vrf_unspec))
        self._trap = (rsp, frame, state)
        self._flushed = []

    def flushed_writes_saved(self, seqs):
        """The younger commands with sequence numbers seqs, flushed behind the
        last TRAP (the model still trapped), wrote their destination beats
        before the flush: the history buffer saved the old value of each such
        beat (the register state before that command, in program order, under
        the configuration it was stamped with) and the trap's restore writes
        it back. When one of those old values holds an uncorrectable word,
        the trapping command completes MCHECK with cause ECC_UE instead of
        TRAP, with the trap's flags and element, and the destinations (the
        trapping command's and those writers') are unspecified (programming
        model, Instruction semantics, exceptions and traps, the paragraph on
        restored words; commit chapter, Save and Restore). Whether a younger
        command wrote before the flush is timing, which the caller knows and
        this model does not.

        Returns the trapping command's expected response (the TRAP unchanged
        when no saved value is damaged). Raises ValueError when the model is
        not trapped by a TRAP, when a sequence number is not that of a command
        flushed behind it, or when the model cannot tell which beats a named
        command wrote (replayed, it is not an OK writer of the VRF)."""
        if not self.trapped or self._trap is None:
            raise ValueError("flushed_writes_saved: the model is not trapped by a TRAP")
        rsp, frame, state = self._trap
        seqs = set(seqs)
        missing = seqs - {q for q, _ in self._flushed}
        if missing:
            raise ValueError(f"flushed_writes_saved: {sorted(missing)} not flushed behind "
                             f"the trap (seq {rsp.seq})")
        # replay the flushed commands in program order on a copy of the state
        sim = OgvModel.__new__(OgvModel)
        sim.__dict__.update(state)
        sim.vrf, sim.ue_words = bytearray(state["vrf"]), set(state["ue_words"])
        sim.vrf_unspec, sim.unspec_reads = set(state["vrf_unspec"]), []
        sim.residue_next, sim.lc_next = set(state["residue_next"]), set(state["lc_next"])
        sim.trapped, sim.forced_mcheck, sim._trap, sim._flushed = False, None, None, []
        damaged = False
        dests = []
        for q, fr in self._flushed:
            named = q in seqs
            if fr[0] & 0xF == C.CLS_STORE and not named:
                continue  # writes no register (the model's memory is not replayed)
            if fr[0] & 0xF == C.CLS_STORE:
                raise ValueError(f"flushed_writes_saved: seq {q} is a store")
            before = set(sim.ue_words)
            grp = sim.dest_group(fr)
            sim._saved = set() if named else None
            out = sim.execute(fr)
            wrote, sim._saved = sim._saved, None
            sim.trapped = False  # speculative: flushed commands do not stop each other
            if not named:
                continue
            if out.rsp is not None and out.rsp.status != C.ST_OK or not wrote:
                raise ValueError(f"flushed_writes_saved: seq {q} ({out.kind}) is not a "
                                 f"writer whose written beats the model knows")
            damaged |= any((r, b) in wrote for r, b, _ in before)
            dests.append(grp)
        if not damaged:
            return rsp
        new = replace(rsp, status=C.ST_MCHECK, cause=C.C_ECC_UE)
        self._trap = (new, frame, state)
        self._unspecify_dest(frame)
        rb = self.g.vreg_bytes
        for grp in dests:
            if grp is not None:
                self.vrf_unspec.update(range(grp[0] * rb, (grp[0] + grp[1]) * rb))
        return new

    # ------------------------------------------------------------------ machine checks
    def dest_group(self, frame):
        """(first register, registers) of the destination a vector command may
        write under the current configuration, or None (no register written)."""
        w = frame[0]
        cls, funct = w & 0xF, (w >> 4) & 0x3F
        vd, widen = _bits(w, 10, 14), _bits(w, 31, 31)
        if cls == C.CLS_LOAD:
            n = self.lmul * SEG.nf_of(w)
        elif R.is_reduction(cls, funct):
            n = 1  # element 0 of VD
        elif cls in (C.CLS_FMA, C.CLS_DIV):
            n = self.lmul * (2 if widen else 1)
        elif cls == C.CLS_MISC:
            if funct == C.MVFS:
                return None
            # a widening convert writes up to four times the group (FP8 to FP32)
            n = MiscClass.dst_regs(funct, _bits(w, 37, 39), _bits(w, 34, 36), self.sew,
                                   self.lmul, F8Fields.of(w))
        else:
            return None
        return vd, max(1, min(n, 32 - vd))

    def _unspecify_dest(self, frame):
        grp = self.dest_group(frame)
        if grp is None:
            return
        rb = self.g.vreg_bytes
        self.vrf_unspec.update(range(grp[0] * rb, (grp[0] + grp[1]) * rb))

    def expect_mcheck(self, cause):
        """The next command that is not FLUSHED completes MCHECK with cause
        (flags, element and result 0) without executing: no register or
        memory write, its destination unspecified, the unit trapped."""
        self.forced_mcheck = cause

    def machine_check_last(self, cause):
        """The youngest command completes MCHECK with cause (flags, element and
        result 0) instead of what execute() gave it: its effects on the VRF,
        the accrued flags and the trapped state are undone, the unit traps,
        and its destination becomes unspecified. Returns the expected
        response, or raises ValueError for a command that cannot be undone (a
        store: its memory writes; a configuration command)."""
        if self._last is None:
            raise ValueError("machine_check_last: no command executed")
        seq, frame, vrf, accrued, unspec, ue, trapped = self._last
        w = frame[0]
        if trapped:
            raise ValueError("machine_check_last: the command was already FLUSHED")
        if w & 0xF in (C.CLS_STORE, C.CLS_CFG):
            raise ValueError("machine_check_last: a store or configuration command "
                             "cannot be undone by the model")
        self.vrf[:] = vrf
        self.accrued = accrued
        self.vrf_unspec = unspec
        self.ue_words = ue
        self.vl = self._last_vl
        self.trapped = True
        self._trap, self._flushed = None, []  # a machine check, not a trap
        self._unspecify_dest(frame)
        return Rsp(status=C.ST_MCHECK, cause=cause, htag=_bits(w, 48, 63), seq=seq)

    def _note_reads(self, groups, what):
        """Record a command that reads unspecified VRF bytes."""
        if not self.vrf_unspec:
            return
        rb = self.g.vreg_bytes
        for reg, nelem, width in groups:
            lo = reg * rb
            if any(b in self.vrf_unspec for b in range(lo, lo + nelem * width // 8)):
                self.unspec_reads.append(((self.seq - 1) & 0xFFFF, what))
                return

    def _specify(self, reg, nelem, width):
        """Elements [0, nelem) of width bits of the group at reg were written."""
        if self.vrf_unspec:
            lo = reg * self.g.vreg_bytes
            self.vrf_unspec.difference_update(range(lo, lo + nelem * width // 8))

    def _is_legal_clrtrap(self, frame):
        w = frame[0]
        return (len(frame) == 1 and w & 0xF == C.CLS_CFG and (w >> 4) & 0x3F == C.CLRTRAP
                and _bits(w, 10, 31) == 0 and _bits(w, 34, 47) == 0)

    def _dispatch(self, frame, out, htag, seq):
        w = frame[0]
        if w & 0xF == C.CLS_FMA and (w >> 4) & 0x3F == FDOT4:
            return self._fdot4(frame, out)
        nb = scalar_beats(w)
        if nb is None:
            raise Illegal("class/funct")
        if len(frame) != 1 + nb:
            raise Illegal("malformed frame")
        cls = w & 0xF
        # MISC: F8A, F8CVT and SAT are judged by MiscClass.illegal
        rsvd = _bits(w, 40, 47) & ~(F8_FIELDS if cls == C.CLS_MISC else 0)
        if rsvd and not (cls in (C.CLS_LOAD, C.CLS_STORE) and not _bits(w, 44, 47)):
            raise Illegal("reserved bits 47:40")  # LOAD/STORE: NF and FOF in 43:40
        if cls == C.CLS_CFG:
            return self._config(w, out)
        if cls == C.CLS_FMA:
            unit = "FMA"
        elif cls == C.CLS_DIV:
            unit = "DIV"
        elif cls == C.CLS_MISC:
            unit = "MISC"
        else:
            unit = "LOAD" if cls == C.CLS_LOAD else "STORE"
        if unit not in self.units:
            raise Illegal(f"unit {unit} not in this build")
        rm = _bits(w, 25, 27)
        if rm in (5, 6):
            raise Illegal("RM 5/6")
        rm = self.dyn_rm if rm == C.RM_DYN else rm
        if unit in ("LOAD", "STORE"):
            return self._loadstore(frame, unit, out, htag, seq)
        if R.is_reduction(cls, (w >> 4) & 0x3F):
            return R.execute(self, frame, rm, out)
        return self._arith(frame, unit, rm, out)

    # ------------------------------------------------------------- configuration
    def _config(self, w, out):
        funct = (w >> 4) & 0x3F
        if _bits(w, 34, 47):
            raise Illegal("reserved bits 47:34")
        allowed = {C.SETVL: 0xFFFF3C00, C.SETRM: 0x1C00, C.SETTRAP: 0x7C00}.get(funct, 0)
        if (w & 0xFFFFFC00) & ~allowed & 0xFFFFFFFF:
            raise Illegal("reserved configuration bits")
        out.kind = ["SETVL", "SETRM", "SETTRAP", "CLRTRAP", "FENCE", "GETFLAGS",
                    "CLRFLAGS"][funct]
        if funct == C.SETVL:
            sew_c, lmul_c, avl = _bits(w, 10, 11), _bits(w, 12, 13), _bits(w, 16, 31)
            self.sew = 8 if sew_c == 0 else C.SEW_ENC[sew_c]
            self.lmul = 1 << lmul_c
            self.vl = min(avl, self.vlmax())
            return C.ST_OK, 0, 0, 0, self.vl
        if funct == C.SETRM:
            rm = _bits(w, 10, 12)
            if rm > 4:
                raise Illegal("SETRM mode")
            self.dyn_rm = rm
        elif funct == C.SETTRAP:
            self.trap_en = _bits(w, 10, 14)
        elif funct == C.GETFLAGS:
            return C.ST_OK, 0, 0, 0, self.accrued
        elif funct == C.CLRFLAGS:
            self.accrued = 0
        return C.ST_OK, 0, 0, 0, 0

    # ------------------------------------------------------------- arithmetic
    def _aligned(self, reg, size, what):
        if reg % size:
            raise Illegal(f"{what} v{reg} not aligned to {size}")

    def _arith(self, frame, unit, rm, out):
        w = frame[0]
        funct = (w >> 4) & 0x3F
        vd, vs1, vs2 = _bits(w, 10, 14), _bits(w, 15, 19), _bits(w, 20, 24)
        fmt, vscal, widen = _bits(w, 28, 29), _bits(w, 30, 30), _bits(w, 31, 31)
        dtype, stype = _bits(w, 34, 36), _bits(w, 37, 39)
        sew, lmul, vl = self.sew, self.lmul, self.vl
        scalar = frame[1] if len(frame) > 1 else 0
        if widen:
            if not (unit == "FMA" and funct <= C.NMSAC and fmt in (C.FP16, C.BF16)
                    and sew == 16 and lmul <= 4):
                raise Illegal("WIDEN")
        if C.FMT_WIDTH[fmt] != sew and not (unit == "MISC" and not MiscClass.checks_fmt(funct)):
            raise Illegal("FMT does not match SEW")
        f8 = F8Fields.of(w) if unit == "MISC" else None  # FP8 conversion bits
        why = (DivClass.illegal(funct, vscal) if unit == "DIV" else
               MiscClass.illegal(funct, vscal, stype, dtype, sew, lmul, vd, vs2, f8)
               if unit == "MISC" else None)
        if why:
            raise Illegal(why)
        # operand usage
        rd_vs1, rd_vs2, wr_vd, dw = not vscal, True, True, 32 if widen else sew
        if unit == "DIV":
            rd_vs1 = DivClass.reads_vs1(funct, vscal)
        elif unit == "MISC":
            rd_vs1 = MiscClass.reads_vs1(funct, vscal)
            rd_vs2 = MiscClass.reads_vs2(funct)
            wr_vd = MiscClass.writes_vd(funct)
            dw = MiscClass.dst_width(funct, dtype, sew, f8, stype)
        dst_regs = max(1, lmul * dw // sew)
        self._aligned(vd, dst_regs, "VD") if wr_vd else None
        if rd_vs1:
            self._aligned(vs1, lmul, "VS1")
        if rd_vs2:
            self._aligned(vs2, lmul, "VS2")
        if widen:
            for s, used in ((vs1, rd_vs1), (vs2, rd_vs2)):
                if used and s < vd + dst_regs and vd < s + lmul:
                    raise Illegal("widening destination overlaps a source")
        sw = 16 if widen else sew
        efmt = fmt
        rd_vd = wr_vd and unit == "FMA" and funct >= C.MACC
        groups = [(vs1, vl, sw)] if rd_vs1 else []
        groups += [(vs2, vl, sw)] if rd_vs2 else []
        groups += [(vd, vl, dw)] if rd_vd else []
        if self._reads_ue(groups) or (wr_vd and self._merge_reads_ue(vd, vl, dw, unit)):
            if unit == "FMA":
                self._take_residue()
                self._take_lc()
            out.kind = f"{unit}.{funct} ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        if unit == "FMA" and self._take_residue():
            self._take_lc()
            out.kind = f"{unit}.{funct} RESIDUE"
            return C.ST_MCHECK, 0, C.C_RESIDUE, 0, 0
        if unit == "FMA" and self._take_lc():
            out.kind = f"{unit}.{funct} LANE_CMP"
            return C.ST_MCHECK, 0, C.C_LANE_CMP, 0, 0
        self._note_reads(groups, f"{unit}.{funct}")
        sval = scalar & ((1 << sw) - 1)
        new_vrf = bytearray(self.vrf)
        flags_or = 0
        trap_elem = None
        result = 0
        for i in range(vl):
            scal = vscal or (unit == "MISC" and MiscClass.scalar_operand(funct, vscal))
            a = sval if scal else (
                self.get_elem(vs1, i, sw) if rd_vs1 else 0)
            b = self.get_elem(vs2, i, sw) if rd_vs2 else 0
            d = self.get_elem(vd, i, dw) if wr_vd else 0
            if unit == "FMA":
                if widen:
                    r, fl = F.fma_funct_widen(efmt, funct, a, b, d, rm)
                else:
                    r, fl = F.fma_funct(efmt, funct, a, b, d, rm)
            elif unit == "DIV":
                r, fl = DivClass.elem(funct, efmt, a, b, rm)
            else:
                r, fl = MiscClass.elem(funct, efmt, a, b, rm, stype, dtype, sew, f8)
            flags_or |= fl
            if trap_elem is None and fl & self.trap_en:
                trap_elem = i
            if wr_vd:
                self.set_elem(new_vrf, vd, i, dw, r)
        if unit == "MISC" and funct == C.MVFS:
            result = self.get_elem(vs2, 0, sew)
        out.kind = f"{unit}.{funct}"
        out.fma_elems = vl if unit == "FMA" else 0
        if trap_elem is not None:
            if wr_vd and self._restore_finds_ue(vd, vl, dw):
                out.kind = f"{unit}.{funct} TRAP, restore ECC_UE"
                return C.ST_MCHECK, flags_or, C.C_ECC_UE, trap_elem, 0
            return C.ST_TRAP, flags_or, C.C_FP, trap_elem, 0
        self.vrf = new_vrf
        if wr_vd:
            self._written(vd, vl, dw)
            self._specify(vd, vl, dw)
        self.accrued |= flags_or
        return C.ST_OK, flags_or, 0, 0, result

    # ------------------------------------------------------------- FDOT4
    def _fdot4(self, frame, out):
        """FDOT4 (programming model, FP8 and the four-way dot product): for every
        FP32 element i < VL, d[i] = round(d[i] + sum over k of a[4i+k] x b[4i+k])
        with exact products and sum (fp8.fdot4_ref). VL counts dot products at
        SEW 32; word i of the VS1 and VS2 groups holds the FP8 elements 4i..4i+3
        (byte k is element 4i+k); with VSCALAR byte k of the scalar's low 32 bits
        is a[4i+k] for every i. Machine checks, traps and rollback as an FMA."""
        w = frame[0]
        if len(frame) != 1 + _bits(w, 30, 30):
            raise Illegal("malformed frame")
        if _bits(w, 40, 47) & ~((1 << (F8A_BIT - 40)) | (1 << (F8B_BIT - 40))):
            raise Illegal("reserved bits 47:40 (FDOT4 defines F8A and F8B only)")
        if "FMA" not in self.units:
            raise Illegal("unit FMA not in this build")
        rm = _bits(w, 25, 27)
        if rm in (5, 6):
            raise Illegal("RM 5/6")
        rm = self.dyn_rm if rm == C.RM_DYN else rm
        vd, vs1, vs2 = _bits(w, 10, 14), _bits(w, 15, 19), _bits(w, 20, 24)
        fmt, vscal, widen = _bits(w, 28, 29), _bits(w, 30, 30), _bits(w, 31, 31)
        fa, fb = _bits(w, F8A_BIT, F8A_BIT), _bits(w, F8B_BIT, F8B_BIT)
        if widen:
            raise Illegal("WIDEN on FDOT4")
        if fmt != C.FP32 or self.sew != 32:
            raise Illegal("FDOT4 needs FMT FP32 and SEW 32")
        lmul, vl = self.lmul, self.vl
        self._aligned(vd, lmul, "VD")
        self._aligned(vs2, lmul, "VS2")
        if not vscal:
            self._aligned(vs1, lmul, "VS1")
        groups = ([] if vscal else [(vs1, vl, 32)]) + [(vs2, vl, 32), (vd, vl, 32)]
        name = f"FDOT4.{F8.FP8_NAMES[fa]}x{F8.FP8_NAMES[fb]}" + (".vs" if vscal else "")
        if self._reads_ue(groups):
            self._take_residue()
            self._take_lc()
            out.kind = f"{name} ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        if self._take_residue():
            self._take_lc()
            out.kind = f"{name} RESIDUE"
            return C.ST_MCHECK, 0, C.C_RESIDUE, 0, 0
        if self._take_lc():
            out.kind = f"{name} LANE_CMP"
            return C.ST_MCHECK, 0, C.C_LANE_CMP, 0, 0
        self._note_reads(groups, name)
        sbytes = [(frame[1] >> (8 * k)) & 0xFF for k in range(4)] if vscal else None
        new_vrf = bytearray(self.vrf)
        flags_or = 0
        trap_elem = None
        for i in range(vl):
            wa = None if vscal else self.get_elem(vs1, i, 32)
            wb = self.get_elem(vs2, i, 32)
            ab = sbytes or [(wa >> (8 * k)) & 0xFF for k in range(4)]
            bb = [(wb >> (8 * k)) & 0xFF for k in range(4)]
            r, fl = F8.fdot4_ref(ab, bb, self.get_elem(vd, i, 32), fa, fb, rm)
            flags_or |= fl
            if trap_elem is None and fl & self.trap_en:
                trap_elem = i
            self.set_elem(new_vrf, vd, i, 32, r)
        out.kind = name
        out.fma_elems = vl
        if trap_elem is not None:
            if self._restore_finds_ue(vd, vl, 32):
                out.kind = f"{name} TRAP, restore ECC_UE"
                return C.ST_MCHECK, flags_or, C.C_ECC_UE, trap_elem, 0
            return C.ST_TRAP, flags_or, C.C_FP, trap_elem, 0
        self.vrf = new_vrf
        self._written(vd, vl, 32)
        self._specify(vd, vl, 32)
        self.accrued |= flags_or
        return C.ST_OK, flags_or, 0, 0, 0

    # ------------------------------------------------------------- load / store
    def _mpu_ok(self, addr, n, write):
        if not self.mpu:
            return True
        for k in range(n):
            a = (addr + k) & 0xFFFFFFFF
            if not any(r.base <= a <= r.limit and (r.wr if write else r.rd)
                       for r in self.mpu):
                return False
        return True

    def _loadstore(self, frame, unit, out, htag, seq):
        w = frame[0]
        funct = (w >> 4) & 0x3F
        vd, vs2 = _bits(w, 10, 14), _bits(w, 20, 24)
        fmt, vscal, widen = _bits(w, 28, 29), _bits(w, 30, 30), _bits(w, 31, 31)
        if funct not in self.ls_functs:
            raise Illegal(f"{unit} function {funct} not in this build")
        if vscal or widen:
            raise Illegal("VSCALAR/WIDEN on a memory access")
        if self.ls_check_fmt and C.FMT_WIDTH[fmt] != self.sew and self.sew != 8:
            raise Illegal("FMT does not match SEW")
        base = frame[1]
        if base >> 32:
            raise Illegal("base address above 32 bits")
        stride = frame[2] if funct == C.LS_STRIDED else 0
        if stride >> 63:
            stride -= 1 << 64
        sew, lmul, vl = self.sew, self.lmul, self.vl
        nb = sew // 8
        self._aligned(vd, lmul, "VD")
        if funct == C.LS_INDEXED:
            self._aligned(vs2, lmul, "VS2")
        if SEG.applies(w):  # segmented or fault-only-first (segment.py)
            why = SegAccess.illegal(unit == "STORE", funct, SEG.nf_of(w), SEG.fof_of(w), vd,
                                    lmul)
            if why:
                raise Illegal(why)
            return SegAccess(self).run(w, funct, base, stride, out, htag, seq)
        addrs = []
        for i in range(vl):
            if funct == C.LS_UNIT:
                a = base + i * nb
            elif funct == C.LS_STRIDED:
                a = base + i * stride
            else:
                a = base + self.get_elem(vs2, i, sew)
            addrs.append(a & 0xFFFFFFFF)
        store = unit == "STORE"
        out.kind = f"{unit}.{['UNIT', 'STRIDED', 'INDEXED'][funct]}"
        groups = [(vd, vl, sew)] if store else []
        groups += [(vs2, vl, sew)] if funct == C.LS_INDEXED else []
        if self._reads_ue(groups):
            out.kind += " ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        self._note_reads([(vs2, vl, sew)] if funct == C.LS_INDEXED else [], out.kind)
        for i, a in enumerate(addrs):
            cause = None
            if funct != C.LS_UNIT and a % nb:
                cause = C.C_MISALIGNED
            elif not self._mpu_ok(a, nb, store):
                cause = C.C_STORE_PERM if store else C.C_LOAD_PERM
            elif not store:
                r = self.mem.rd_error(a, nb)
                if r == C.RESP_SLVERR:
                    cause = C.C_LOAD_SLVERR
                elif r == C.RESP_DECERR:
                    cause = C.C_LOAD_DECERR
            if cause is not None:
                return C.ST_TRAP, 0, cause, i, 0  # the tail beat is not written: no merge
        if not store and self._merge_reads_ue(vd, vl, sew, "LOAD"):
            out.kind += " merge ECC_UE"
            return C.ST_MCHECK, 0, C.C_ECC_UE, 0, 0
        if store:
            err = C.RESP_OKAY
            for i, a in enumerate(addrs):
                self.mem.write(a, self.get_elem(vd, i, sew).to_bytes(nb, "little"))
                self.mem.note_writer(a, nb, seq)
                off = vd * self.g.vreg_bytes + i * nb
                for k in range(nb):
                    if off + k in self.vrf_unspec:
                        self.mem.mark_unspecified(a + k, 1)
                    else:
                        self.mem.unspecified.discard((a + k) % self.mem.size)
                e = self.mem.wr_error(a, nb)
                if e and not err:
                    err = e
            if err:
                for a in addrs:
                    self.mem.mark_unspecified(a, nb)
                cause = C.C_STORE_SLVERR if err == C.RESP_SLVERR else C.C_STORE_DECERR
                out.bus_errors.append(Rsp(status=C.ST_BUS_ERROR, cause=cause, htag=htag,
                                          seq=seq))
        else:
            for i, a in enumerate(addrs):
                v = int.from_bytes(self.mem.read(a, nb), "little")
                self.set_elem(self.vrf, vd, i, sew, v)
            self._written(vd, vl, sew)
            self._specify(vd, vl, sew)
        return C.ST_OK, 0, 0, 0, 0
