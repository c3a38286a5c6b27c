"""Base of the top-level tests of a flush in the cycle a writer requests its
VRF write (the programming model's and the architecture's precise-trap
rule: at a trap, the trapping instruction's and every younger instruction's
destinations are restored or never written; every older result is written).

A case puts one writer W (an FMA pipe's FP32 or FP16 beats, the misc pipe's
MIN or a convert, the divide unit's DIV or SQRT, the load path's unit-stride
or strided load) next to one trapping instruction X:

- trap first: X, then W d cycles later on the command stream (X an FP16
  LMUL 8 FMA raising NV with NV enabled, or, for an FMA writer, a load
  whose element m hits an MPU hole, read latency 40), or with the trap
  moved d cycles later (DIV, SQRT: the read latency of that load X). W's
  destination beats are written before the flush (saved, then restored),
  cut by it, or never written.
- writer first: W, then X (an FMA that raises NV with NV enabled) d = 0,
  2, ... 20 cycles later: X completes while W still writes, and its flush
  follows W's commit; W's result must be written.

Every case starts from an idle unit with fresh old values in W's and X's
destination groups, and is followed by a register dump compared with the
reference model (check_vrf_now); the scoreboard compares every response
(TRAP, FLUSHED, OK) in order. The write watch checks, from the
specification's rules: exactly one flush per case; from the flush cycle to
the TRAP response no writer is granted and the bank write ports carry only
history restores (commit chapter, Trap sequence); W writes each destination
beat at most once, and exactly once when it is older than X (commit
chapter, Reservation).

Trap-first sweeps are placed by a calibration case: the knob value that
puts W's first write on the flush cycle is measured once, and the sweep
runs SPAN steps of one cycle around it. A sweep's precondition (checked,
a test whose precondition fails has not tested its case): some case has a
W write granted in the cycle before the flush (its history save is pushed
in the flush cycle), and some case has the flush cut W's writes (some of
its destination beats written before the flush, the others never). A
writer-first sweep needs a case whose flush comes within 6 cycles of W's
last write."""

from dataclasses import dataclass

from model import consts as C
from model import encode as E

from .ogv_base_test import OgvBaseTest
from .ogv_stim import pack
from .ogv_trap_base import OgvTrapBase
from .ogv_wr_watch import OgvWrWatch

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
HOLE = 0x38000  # [HOLE, HOLE + 0x1000) is in no MPU region
REGIONS = [(0x00000, HOLE - 1, RW), (HOLE + 0x1000, 0x3FFFF, RW)]
FMT = {16: C.FP16, 32: C.FP32, 64: C.FP64}
ONE = {16: 0x3C00, 32: 0x3F800000, 64: 0x3FF0000000000000}
SNAN = {16: 0x7D00, 32: 0x7FA00000, 64: 0x7FF4000000000000}
TRAP_FIRST, WRITER_FIRST = "trap first", "writer first"
# register groups: X writes v0 (reads v8), W writes v16 and reads v24 (and v8)
XD, XS, WD, WS = 0, 8, 16, 24
SRC_POOL = 0x2000     # W's sources (random memory)
OLD_POOL = 0x10000    # fresh old values of the destinations, one window per case
LOAD_POOL = 0x20000   # W loads read here
XSRC = 0x8000         # X's source vector


@dataclass
class Writer:
    name: str
    sew: int
    lmul: int        # W's LMUL
    dst_regs: int    # registers of W's destination group
    trap: str        # X of the trap-first sweep: "fma_slow" or "mpu"
    knob: str        # what the trap-first sweep moves: "gap" (W) or "latency" (X)


WRITERS = {
    # an FMA writer behind an FMA X on the one pipe of the safety-monitor
    # configuration could not write before X's flush: its X is a load
    "fma32": Writer("fma32", 32, 8, 8, "mpu", "gap"),
    "fma16": Writer("fma16", 16, 4, 4, "mpu", "gap"),
    "misc": Writer("misc", 32, 8, 8, "fma_slow", "gap"),
    "cvt": Writer("cvt", 32, 8, 8, "fma_slow", "gap"),
    "div": Writer("div", 32, 1, 1, "mpu", "latency"),
    "sqrt": Writer("sqrt", 64, 1, 1, "mpu", "latency"),
    "ld_unit": Writer("ld_unit", 32, 8, 8, "fma_slow", "gap"),
    "ld_strided": Writer("ld_strided", 32, 2, 2, "fma_slow", "gap"),
}
XLAT = 40  # read latency of a load X in a sweep on the command distance


class OgvFlushWrBase(OgvTrapBase):
    KINDS = ()          # writer kinds of the test (WRITERS keys)
    SPAN = 21           # knob steps per trap-first sweep
    WF_DIST = range(0, 21, 2)  # command distances of the writer-first sweep
    BUS_WATCH = False   # the trap tests' AXI bus watch (check_not_written)
    QUIET = True        # no back-pressure, fixed read latency

    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED})
        if self.QUIET:
            cfg.quiet()

    def build_phase(self):
        # the trap base's bus watch only where a test checks the AXI write
        # channels (it samples every cycle; the write watch has the rest)
        if self.BUS_WATCH:
            super().build_phase()
        else:
            OgvBaseTest.build_phase(self)
            self.watch = None
        self.ww = OgvWrWatch("ww", self, self.dut, self.cfg)

    def check_phase(self):
        if self.watch is None:
            OgvBaseTest.check_phase(self)
        else:
            super().check_phase()

    # ------------------------------------------------------------------ setup
    async def setup_mpu(self):
        """Two regions (the safety-monitor configuration has two) leave a
        4 KB hole at HOLE; a load whose element m reaches it traps with
        LOAD_PERM at element m."""
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)

    def bpr(self):
        return self.g.vlen // (64 * self.g.nlanes)

    def vlmax(self, sew, lmul):
        return lmul * self.g.vlen // sew

    def slots(self, reg, nregs):
        return set(range(reg * self.bpr(), (reg + nregs) * self.bpr()))

    def source_frames(self, w):
        """W's sources, once per writer kind: v24 (and v8 for MIN) at W's SEW."""
        return [E.setvl(self.vlmax(w.sew, 8), w.sew, 8),
                E.load(WS, SRC_POOL, sew=w.sew),
                E.load(XS, SRC_POOL + 0x1000, sew=w.sew), E.fence()]

    def case_setup_frames(self, n, w, xkind, k):
        """Fresh old values in v0-v7 and v16-v23, and X's source v8 (ONE
        but a signaling NaN at element k) at X's SEW and LMUL."""
        xsew, xlmul = self.x_geom(w, xkind)
        vl = self.vlmax(xsew, xlmul)
        a = [ONE[xsew]] * vl
        a[k] = SNAN[xsew]
        self.set_memory(XSRC, pack(a, xsew))
        old = OLD_POOL + (n * 0x400) % 0xF000
        return [E.setvl(self.vlmax(64, 8), 64, 8),
                E.load(XD, old, sew=64), E.load(WD, old + 0x200, sew=64),
                E.setvl(vl, xsew, xlmul), E.load(XS, XSRC, sew=xsew), E.fence()]

    # ------------------------------------------------------------------ commands
    @staticmethod
    def x_geom(w, xkind):
        """(SEW, LMUL) of X."""
        if xkind == "fma_slow":
            return 16, 8
        return w.sew, 1

    def x_frames(self, w, xkind, htag):
        """The trapping instruction X with its configuration commands:
        fma_fast and fma_slow MUL v0 = v8 x v8 with NV enabled (v8 holds a
        signaling NaN at element k; fma_slow is an FP16 LMUL 8 FMA, 16
        two-pass beats, reported after its last beat); mpu a load into v0
        whose element m (the first of its second bus beat) lies in the MPU
        hole: LOAD_PERM at element m after its first bus beat was read."""
        xsew, xlmul = self.x_geom(w, xkind)
        frames = [E.setvl(self.vlmax(xsew, xlmul), xsew, xlmul)]
        if xkind == "mpu":
            m = max(1, self.g.beat_bytes // (xsew // 8))
            return frames + [E.load(XD, HOLE - m * xsew // 8, sew=xsew, htag=htag)]
        return frames + [E.settrap(C.NV), E.fma(C.MUL, XD, XS, XS, fmt=FMT[xsew], htag=htag),
                         E.settrap(0)]

    def w_frames(self, w, n, htag):
        vl = self.vlmax(w.sew, w.lmul)
        f = [E.setvl(vl, w.sew, w.lmul)]
        addr = LOAD_POOL + (n * 0x600) % 0x10000
        if w.name == "fma32":
            return f + [E.fma(C.MACC, WD, WS, WS, fmt=C.FP32, htag=htag)]
        if w.name == "fma16":
            return f + [E.fma(C.MUL, WD, WS, WS, fmt=C.FP16, htag=htag)]
        if w.name == "misc":
            return f + [E.misc(C.MIN, WD, XS, WS, fmt=C.FP32, htag=htag)]
        if w.name == "cvt":
            return f + [E.misc(C.CVT, WD, 0, WS, rm=C.RTZ, stype=C.T_FP32, dtype=C.T_I32,
                               htag=htag)]
        if w.name == "div":
            return f + [E.div(C.DIV, WD, WS, WS + 1, fmt=C.FP32, htag=htag)]
        if w.name == "sqrt":
            return f + [E.div(C.SQRT, WD, 0, WS, fmt=C.FP64, htag=htag)]
        if w.name == "ld_unit":
            return f + [E.load(WD, addr, sew=32, htag=htag)]
        if w.name == "ld_strided":
            return f + [E.load(WD, addr, sew=32, funct=C.LS_STRIDED, stride=12, htag=htag)]
        raise ValueError(w.name)

    # ------------------------------------------------------------------ one case
    async def run_case(self, n, w, order, xkind, gap, latency=None, rng=None):
        """One case; returns its record (offsets of W's writes from the
        flush) after the register check."""
        rng = rng or self.cfg.rng(f"case{n}")
        xsew, xlmul = self.x_geom(w, xkind)
        k = rng.randrange(self.vlmax(xsew, xlmul))
        await self.send(self.case_setup_frames(n, w, xkind, k))
        await self.drain()
        hx, hw = 0x1000 + n, 0x2000 + n
        xf = self.x_frames(w, xkind, hx)
        wf = self.w_frames(w, n, hw)
        first, second = (xf, wf) if order == TRAP_FIRST else (wf, xf)
        if latency is not None:
            self.env.mem.rd.latency = latency
        self.ww.clear()
        await self.send(first)
        await self.env.driver.idle()
        if gap:
            await self.cycles(gap)
        await self.send(second)
        await self.drain()
        if latency is not None:
            self.env.mem.rd.latency = self.cfg.rd_latency
        rec = self.analyse(n, w, order, xkind, gap, latency, hx)
        await self.check_vrf_now(f"case {n} ({w.name}, {order}, X {xkind}, gap {gap}, "
                                 f"latency {latency})")
        return rec

    def check_flush_rules(self, label, hx):
        """One flush cycle in the case; from it to X's TRAP response no
        writer grant and no bank write but history restores. Returns
        (flush cycle, TRAP response cycle), or None when they are missing."""
        ww = self.ww
        if not self.check(len(ww.flushes) == 1,
                          f"{label}: {len(ww.flushes)} flush cycles, expected 1"):
            return None
        t_f = ww.flushes[0]
        t_rsp = ww.rsp_cycle(hx)
        if not self.check(t_rsp is not None and t_rsp > t_f,
                          f"{label}: no TRAP response of X after the flush cycle {t_f}"):
            return None
        bad = [(c, s) for c, s, r in ww.writes if t_f <= c <= t_rsp and not r]
        self.check(not bad, f"{label}: bank writes other than history restores between the "
                            f"flush (cycle {t_f}) and the TRAP response: {bad[:6]}")
        gnts = [(c, name, s) for c, name, s, g in ww.reqs if g and t_f <= c <= t_rsp]
        self.check(not gnts, f"{label}: writer grants from the flush cycle {t_f} on: "
                             f"{gnts[:6]}")
        return t_f, t_rsp

    def analyse(self, n, w, order, xkind, gap, latency, hx):
        ww = self.ww
        label = f"case {n} ({w.name}, {order}, X {xkind}, gap {gap}, latency {latency})"
        rec = {"n": n, "gap": gap, "latency": latency, "before": [], "cut": False,
               "last_gap": None, "ok": False}
        times = self.check_flush_rules(label, hx)
        if times is None:
            return rec
        t_f, t_rsp = times
        wslots = self.slots(WD, w.dst_regs)
        mine = ww.dest_writes(wslots)
        per_slot = {}
        for c, s in mine:
            per_slot[s] = per_slot.get(s, 0) + 1
        twice = {s: m for s, m in per_slot.items() if m > 1}
        self.check(not twice, f"{label}: destination beats of W written more than once: "
                              f"{twice}")
        before = sorted(c - t_f for c, _ in mine if c < t_f)
        rec["before"] = before
        nbeats = len(wslots)
        if order == WRITER_FIRST:
            self.check(len(per_slot) == nbeats and not [c for c, _ in mine if c >= t_f],
                       f"{label}: the older writer wrote {len(per_slot)} of its {nbeats} "
                       f"destination beats before the flush (cycle {t_f}); expected all")
            rec["last_gap"] = -before[-1] if before else None
        else:
            rec["cut"] = 0 < len(per_slot) < nbeats
        rec["ok"] = True
        self.logger.info(f"{label}: flush at {t_f}, TRAP response at {t_rsp}, W writes "
                         f"before the flush at offsets {before}")
        return rec

    # ------------------------------------------------------------------ sweeps
    async def sweep_trap_first(self, w, n0):
        """Calibrate, then SPAN cases one cycle apart around the crossing of
        W's first write and the flush. Returns the number of cases run."""
        if w.knob == "latency":
            # the flush moves with X's read latency; W does not read memory
            cal = 80
            rec = await self.run_case(n0, w, TRAP_FIRST, w.trap, 0, latency=cal)
            first = rec["before"][0] if rec["before"] else None
            self.check_precondition(first is not None,
                                    f"{w.name}: calibration (read latency {cal}) wrote no "
                                    f"W beat before the flush")
            cross = cal + (first if first is not None else -cal // 2)
            lo = max(1, cross - self.SPAN // 2)
            knobs = [(w.trap, 0, lo + i) for i in range(self.SPAN)]
        else:
            # W moves with its distance on the command stream; X does not
            lat = XLAT if w.trap == "mpu" else None
            rec = await self.run_case(n0, w, TRAP_FIRST, w.trap, 0, latency=lat)
            first = rec["before"][0] if rec["before"] else 0
            lo = max(0, -first - self.SPAN // 2)
            knobs = [(w.trap, lo + i, lat) for i in range(self.SPAN)]
        recs = [rec]
        for i, (xk, gap, lat) in enumerate(knobs):
            recs.append(await self.run_case(n0 + 1 + i, w, TRAP_FIRST, xk, gap, latency=lat))
        edge = [r for r in recs if r["before"] and r["before"][-1] == -1]
        cut = [r for r in recs if r["cut"]]
        none = [r for r in recs if r["ok"] and not r["before"]]
        self.logger.info(f"{w.name} trap first: {len(recs)} cases, {len(edge)} with a W write "
                         f"in the cycle before the flush, {len(cut)} cut, {len(none)} with no "
                         f"W write before the flush")
        self.check_precondition(edge, f"{w.name} trap first: no case with a W write granted "
                                      f"in the cycle before the flush")
        self.check_precondition(cut, f"{w.name} trap first: no case where the flush cut W's "
                                     f"writes")
        return len(recs)

    async def sweep_writer_first(self, w, n0):
        recs = []
        for i, gap in enumerate(self.WF_DIST):
            recs.append(await self.run_case(n0 + i, w, WRITER_FIRST, "fma_fast", gap))
        close = [r for r in recs if r["last_gap"] is not None and r["last_gap"] <= 6]
        self.logger.info(f"{w.name} writer first: {len(recs)} cases, {len(close)} with the "
                         f"flush within 6 cycles of W's last write")
        self.check_precondition(close, f"{w.name} writer first: no case with the flush within "
                                       f"6 cycles of the older writer's last write")
        return len(recs)

    async def body(self):
        await self.setup_mpu()
        n = 0
        for name in self.KINDS:
            w = WRITERS[name]
            await self.send(self.source_frames(w))
            await self.drain()
            n += await self.sweep_trap_first(w, n)
            n += await self.sweep_writer_first(w, n)
