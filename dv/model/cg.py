"""Clock gating and quiesce: register map, regions and the expected
gated-cycle behaviour, written from the clock gating chapter and the
register chapter (CG_CTRL, PERF_GATED, STATUS.QUIESCED).

- Region r is gated in a cycle when its functional enable is low: the enable
  is high while a wake term is high and for CG_HOLD cycles after the last
  cycle with its busy term, a wake term or the disable force high. PERF_GATED(r)
  counts gated cycles; the counter of an absent region (FMA pipe 1 with one
  pipe) reads 0.
- Wake terms from the issue register: an FMA uop wakes both FMA pipes and
  the history buffer; a DIV uop the divide unit and the history buffer; a
  MISC uop the misc pipe and the history buffer; a LOAD uop the load data
  path and the history buffer; a STORE uop the store data path only.
  Configuration commands wake nothing.
- A region that no command of a window wakes, and that has been idle for
  more than CG_HOLD cycles at its start, is gated in every cycle of the
  window. CG_CTRL.DIS = 1 keeps every enable high (no gated cycle) except
  while a quiesce request is applied."""

REG_CG_CTRL = 0x038
REG_PERF_GATED0 = 0x080
CG_DIS = 1
STAT_QUIESCED = 1 << 7
CG_HOLD = 8

FMA0, FMA1, DIV, MISC, LD, ST, HB = range(7)
NREGION = 7
NAMES = ["FMA pipe 0", "FMA pipe 1", "divide", "misc", "load data", "store data",
         "history buffer"]

# regions each command class wakes (clock gating chapter, busy and wake terms)
WAKES = {
    "FMA": {FMA0, FMA1, HB},
    "DIV": {DIV, HB},
    "MISC": {MISC, HB},
    "LOAD": {LD, HB},
    "STORE": {ST},
    "CFG": set(),
}


def present(geom):
    """Regions present in a configuration."""
    return [r for r in range(NREGION) if r != FMA1 or geom.nfma > 1]


def used_by(classes):
    out = set()
    for c in classes:
        out |= WAKES[c]
    return out
