"""Register-file scrubber: register map, constants and the expected reports,
written from the register chapter (Scrubber) and the register file chapter
(Scrubber). The scrubber changes no architectural state: a corrected word is
written back with its value unchanged, an uncorrectable one is left in place
(the instruction model's ``inject_ecc_ue`` still applies to it), so the
instruction model needs nothing for it; this file predicts the scrubber's
own registers and reports.

- A scrub word is one slot (``reg x BPR + beat``, the NLANES lane words of
  one register beat); the walk reads slots 0 .. NSLOT-1 in order, one per
  interval ``max(CYCLES, MIN_INTERVAL)``.
- A walk read with at least one corrected lane word reports one ECC_CE
  (SCRUB_CE + 1, SAF_CNT(1) + 1) and writes the corrected lanes back; the
  next pass finds the slot clean.
- A walk read with at least one uncorrectable lane word reports one ECC_UE
  (SCRUB_UE + 1, SAF_CNT(2) + 1, SCRUB_UE_SLOT = slot with VALID) on every
  pass: the word is left in place.
- SAF_FIRST.SUB is 1 for a report of the scrubber's walk alone."""

REG_SCRUB_CTRL = 0x030
REG_SCRUB_INTERVAL = 0x034
REG_SCRUB_STATUS = 0x060
REG_SCRUB_CE = 0x064
REG_SCRUB_UE = 0x068
REG_SCRUB_UE_SLOT = 0x06C

SCRUB_EN = 1
IVL_MASK = 0xFFFF
IVL_RESET = 256
MIN_INTERVAL = 16
WAIT_LIMIT = 8
QDEPTH = 4
UE_VALID = 1 << 31
PASS_MAX = 0xFFFF
CNT_MAX = 0xFFFFFFFF
SAF_FIRST_SUB = 1 << 16


def nslot(geom):
    return 32 * (geom.vlen // (64 * geom.nlanes))


def interval(cycles):
    """Applied interval of a SCRUB_INTERVAL value."""
    return max(cycles & IVL_MASK, MIN_INTERVAL)


def pass_bound(geom, cycles):
    """Longest full pass in cycles with nothing to write back (register chapter)."""
    return nslot(geom) * interval(cycles) + WAIT_LIMIT


def status_fields(v):
    return v & 0xFFFF, (v >> 16) & 0xFFFF


def lane_word(model, slot, lane):
    """64-bit data of lane word (slot, lane) in the instruction model's VRF."""
    g = model.g
    bpr = g.vlen // (64 * g.nlanes)
    reg, beat = divmod(slot, bpr)
    off = reg * g.vreg_bytes + beat * g.beat_bytes + 8 * lane
    return int.from_bytes(model.vrf[off:off + 8], "little")


def slot_of(geom, reg, beat=0):
    return reg * (geom.vlen // (64 * geom.nlanes)) + beat


class ScrubExpect:
    """Expected scrubber reports for planted errors: ``ce`` slots (a set of
    lanes each) are reported once, by the first walk read of the slot;
    ``ue`` slots on every walk read."""

    def __init__(self):
        self.ce = {}  # slot -> set of lanes with a single-bit error
        self.ue = {}  # slot -> set of lanes with a double-bit error

    def plant(self, slot, lane, kind):
        (self.ce if kind == "ce" else self.ue).setdefault(slot, set()).add(lane)

    def walk(self, passes=1):
        """(SCRUB_CE increment, SCRUB_UE increment, last UE slot or None)
        after `passes` whole passes over the planted slots."""
        ce = len(self.ce)
        ue = passes * len(self.ue)
        last = max(self.ue) if self.ue else None
        return ce, ue, last
