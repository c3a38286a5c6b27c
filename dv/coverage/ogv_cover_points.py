"""Cover points of the test plan (Cover points) counted by the top-level
scoreboard, from the command frames, the reference model's state before and
after each command and the responses. Enabled only in the coverage mode of
dv/tests/top/run.py (OGV_COVER_FILE names the JSON file written at the end of
the simulation in the test's folder); dv/coverage/report.py adds up the
files of every test and configuration.

Every point has a fixed list of bins, so a bin that no test reaches is
written with a count of 0. Points the scoreboard cannot observe are listed
in UNMEASURED with the reason; the report fails them like a point never hit.

The FENCE point needs the AXI write channel, which the scoreboard does not
see: ogv_cover_mon.py watches the top-level ports in the coverage mode and
calls fence_accepted() on every FENCE command word taken on s_cmd.
"""

import json

from model import consts as C
from model import fparith as F
from model.div_class import DivClass

FLAG_NAMES = [("NV", C.NV), ("DZ", C.DZ), ("OF", C.OF), ("UF", C.UF), ("NX", C.NX)]
FORMS = ["VV", "VS"]
VL_CLASSES = ["zero", "one", "partial_beat", "full"]
OFFSET_CLASSES = ["beat_aligned", "elem_aligned", "byte_offset"]
LENGTH_CLASSES = ["within_one_beat", "one_burst", "several_bursts"]
RESULT_CLASSES = ["zero", "subnormal", "normal", "infinity", "nan"]
AXI_BURST_BEATS = 8

# name -> reason (test plan cover points the scoreboard does not observe)
UNMEASURED = {}

# tininess cases of an element result (programming model: tininess is detected
# after rounding, UF when the result is tiny and inexact)
# DIV has no round_up_to_min_normal bin: a quotient m1 / m2 x 2^k of two p-bit
# significands that is under the smallest normal is at most the p-bit value
# one unit in the last place below it (1 - m1 / (2 m2) is 0 or at least
# 1 / (2 m2), and m2 >= 2^(p-1)), so it is tiny after rounding in every mode.
TININESS = ["tiny_exact", "tiny_inexact", "round_up_to_min_normal"]
TININESS_BINS = [f"FMA.{t}" for t in TININESS] + [f"DIV.{t}" for t in TININESS[:2]]

# legality rules of the front-end chapter (Legality) and the reference model's
# reason for each (model.Illegal); a reason not listed (the divide and misc
# chapters' own rules, units not in the build) counts only in trap_cause
ILLEGAL_RULES = ["malformed", "class_funct", "vector_reserved_bits", "rm_reserved",
                 "fmt_sew", "align_vd", "align_vs1", "align_vs2", "widen_form",
                 "widen_overlap", "mem_vscalar_widen", "mem_base_high",
                 "cfg_reserved_bits", "setrm_mode"]
ILLEGAL_REASONS = [("malformed frame", "malformed"), ("class/funct", "class_funct"),
                   ("RM 5/6", "rm_reserved"), ("FMT does not match SEW", "fmt_sew"),
                   ("VD v", "align_vd"), ("VS1 v", "align_vs1"), ("VS2 v", "align_vs2"),
                   ("WIDEN", "widen_form"),
                   ("widening destination overlaps", "widen_overlap"),
                   ("VSCALAR/WIDEN on a memory access", "mem_vscalar_widen"),
                   ("base address above 32 bits", "mem_base_high"),
                   ("reserved bits 47:34", "cfg_reserved_bits"),
                   ("reserved configuration bits", "cfg_reserved_bits"),
                   ("SETRM mode", "setrm_mode")]

# exponent and fraction widths per format
FMT_BITS = {C.FP64: (11, 52), C.FP32: (8, 23), C.FP16: (5, 10), C.BF16: (8, 7)}


def _bits(w, lo, hi):
    return (w >> lo) & ((1 << (hi - lo + 1)) - 1)


def fp_class(val, fmt):
    ew, fw = FMT_BITS[fmt]
    exp = (val >> fw) & ((1 << ew) - 1)
    frac = val & ((1 << fw) - 1)
    if exp == 0:
        return "zero" if frac == 0 else "subnormal"
    if exp == (1 << ew) - 1:
        return "infinity" if frac == 0 else "nan"
    return "normal"


def _bins():
    pts = {}
    pts["fma_op"] = [f"{f}.{fmt}.{rm}.{form}" for f in C.FMA_NAMES for fmt in C.FMT_NAMES
                     for rm in C.RM_NAMES for form in FORMS]
    pts["fma_widen"] = [f"{C.FMA_NAMES[f]}.{fmt}" for f in range(C.NMSAC + 1)
                        for fmt in ("FP16", "BF16")]
    pts["result_class"] = [f"{fmt}.{c}" for fmt in C.FMT_NAMES for c in RESULT_CLASSES]
    pts["flag_raised"] = [n for n, _ in FLAG_NAMES]
    pts["vl_shape"] = [f"LMUL{lm}.SEW{sew}.{v}" for lm in (1, 2, 4, 8) for sew in (16, 32, 64)
                       for v in VL_CLASSES]
    pts["unit_stride_access"] = [f"{d}.{o}.{ln}" for d in ("LOAD", "STORE")
                                 for o in OFFSET_CLASSES for ln in LENGTH_CLASSES]
    pts["unit_stride_4k_crossing"] = ["LOAD", "STORE"]
    pts["trap_cause"] = [f"FP.{n}" for n, _ in FLAG_NAMES] + [
        "LOAD_SLVERR", "LOAD_DECERR", "ILLEGAL"]
    pts["trap_element"] = ["first", "middle", "last"]
    pts["bus_error"] = ["STORE_SLVERR", "STORE_DECERR"]
    pts["reset_responses_outstanding"] = ["yes"]
    pts["tininess"] = list(TININESS_BINS)
    pts["illegal_rule"] = list(ILLEGAL_RULES)
    pts["fence_writes_outstanding"] = ["yes"]
    return pts


class CoverPoints:
    """Counts of every bin of every point; write() stores them as JSON."""

    def __init__(self, geom, path):
        self.g = geom
        self.path = path
        self.counts = {p: {b: 0 for b in bins} for p, bins in _bins().items()}

    def hit(self, point, b):
        if b in self.counts[point]:
            self.counts[point][b] += 1

    # ---------------------------------------------------------------- events
    def before(self, model):
        """Model state before a command (what the command executes under)."""
        return dict(vl=model.vl, sew=model.sew, lmul=model.lmul, rm=model.dyn_rm,
                    trapped=model.trapped, accrued=model.accrued)

    def command(self, model, pre, frame, out):
        """One command frame and its outcome (Outcome of OgvModel.execute)."""
        if pre["trapped"] or out.kind.startswith(("FLUSHED", "MCHECK(")):
            return
        rsp = out.rsp
        if out.kind.startswith("ILLEGAL"):
            self.hit("trap_cause", "ILLEGAL")
            self._illegal(frame, out.kind[len("ILLEGAL("):-1])
            return
        w = frame[0]
        cls, funct = w & 0xF, _bits(w, 4, 9)
        if cls == C.CLS_CFG:
            return
        vl, sew, lmul = pre["vl"], pre["sew"], pre["lmul"]
        self.hit("vl_shape", f"LMUL{lmul}.SEW{sew}.{self._vl_class(vl, sew, lmul)}")
        status = rsp.status if rsp is not None else C.ST_OK
        flags = rsp.flags if rsp is not None else (model.accrued & ~pre["accrued"])
        if status == C.ST_TRAP:
            self._trap(rsp, vl)
        if cls in (C.CLS_FMA, C.CLS_DIV, C.CLS_MISC) and status in (C.ST_OK, C.ST_TRAP):
            for n, m in FLAG_NAMES:
                if flags & m:
                    self.hit("flag_raised", n)
        if cls == C.CLS_FMA and status in (C.ST_OK, C.ST_TRAP):
            self._fma(model, w, funct, pre, status)
        if cls in (C.CLS_FMA, C.CLS_DIV) and status == C.ST_OK:
            self._tininess(model, frame, pre)
        if cls in (C.CLS_LOAD, C.CLS_STORE) and funct == C.LS_UNIT and vl:
            self._unit_stride(cls, frame[1], vl, sew)

    def bus_error(self, rsp):
        if rsp.cause == C.C_STORE_SLVERR:
            self.hit("bus_error", "STORE_SLVERR")
        elif rsp.cause == C.C_STORE_DECERR:
            self.hit("bus_error", "STORE_DECERR")

    def reset(self, outstanding):
        if outstanding:
            self.hit("reset_responses_outstanding", "yes")

    def fence_accepted(self, writes_outstanding):
        """A FENCE command word taken on s_cmd while writes_outstanding AXI write
        bursts (AW taken, B not yet returned) are open: all of them are older
        stores' (stores reach AW only at their commit, in program order)."""
        if writes_outstanding:
            self.hit("fence_writes_outstanding", "yes")

    # --------------------------------------------------------------- helpers
    def _vl_class(self, vl, sew, lmul):
        per_beat = self.g.beat_bytes * 8 // sew
        vlmax = lmul * self.g.vlen // sew
        if vl == 0:
            return "zero"
        if vl == 1:
            return "one"
        if vl == vlmax:
            return "full"
        if vl % per_beat:
            return "partial_beat"
        return "whole_beats"  # not a bin of the test plan

    def _trap(self, rsp, vl):
        if rsp.cause == C.C_FP:
            for n, m in FLAG_NAMES:
                if rsp.flags & m:
                    self.hit("trap_cause", f"FP.{n}")
        elif rsp.cause == C.C_LOAD_SLVERR:
            self.hit("trap_cause", "LOAD_SLVERR")
        elif rsp.cause == C.C_LOAD_DECERR:
            self.hit("trap_cause", "LOAD_DECERR")
        if rsp.cause in (C.C_FP, C.C_LOAD_SLVERR, C.C_LOAD_DECERR, C.C_LOAD_PERM,
                         C.C_STORE_PERM, C.C_MISALIGNED):
            if rsp.elem == 0:
                self.hit("trap_element", "first")
            elif rsp.elem == vl - 1:
                self.hit("trap_element", "last")
            else:
                self.hit("trap_element", "middle")

    def _fma(self, model, w, funct, pre, status):
        fmt, vscal, widen = _bits(w, 28, 29), _bits(w, 30, 30), _bits(w, 31, 31)
        rm = _bits(w, 25, 27)
        rm = pre["rm"] if rm == C.RM_DYN else rm
        if rm > C.RMM or funct >= len(C.FMA_NAMES):
            return
        fname, fmtname = C.FMA_NAMES[funct], C.FMT_NAMES[fmt]
        if widen:
            self.hit("fma_widen", f"{fname}.{fmtname}")
        else:
            self.hit("fma_op", f"{fname}.{fmtname}.{C.RM_NAMES[rm]}.{FORMS[vscal]}")
        if status != C.ST_OK:
            return  # a trapping instruction writes nothing
        dfmt = C.FP32 if widen else fmt
        width = C.FMT_WIDTH[dfmt]
        vd = _bits(w, 10, 14)
        for i in range(pre["vl"]):
            self.hit("result_class", f"{C.FMT_NAMES[dfmt]}."
                                     f"{fp_class(model.get_elem(vd, i, width), dfmt)}")

    def _illegal(self, frame, reason):
        cfg = frame[0] & 0xF == C.CLS_CFG
        if reason == "reserved bits 47:40":
            self.hit("illegal_rule", "cfg_reserved_bits" if cfg else "vector_reserved_bits")
            return
        for text, rule in ILLEGAL_REASONS:
            if reason.startswith(text):
                self.hit("illegal_rule", rule)
                return

    def _tininess(self, model, frame, pre):
        """Tininess cases of the elements of an OK FMA or DIV command. Only an
        element whose result is zero, subnormal or the smallest normal magnitude
        can be tiny before or after rounding; those are computed again with the
        reference model's element functions on the operands before the command
        (OgvModel keeps them), once in the command's mode for the flags and
        once in RTZ, which is under the smallest normal exactly when the exact
        result is."""
        w = frame[0]
        cls, funct = w & 0xF, _bits(w, 4, 9)
        vd, vs1, vs2 = _bits(w, 10, 14), _bits(w, 15, 19), _bits(w, 20, 24)
        fmt, vscal, widen = _bits(w, 28, 29), _bits(w, 30, 30), _bits(w, 31, 31)
        rm = _bits(w, 25, 27)
        rm = pre["rm"] if rm == C.RM_DYN else rm
        if rm > C.RMM or model._last is None:
            return
        if cls == C.CLS_FMA and funct >= len(C.FMA_NAMES):
            return  # reductions and FDOT4 have no element function of their own here
        old = model._last[2]
        sw = 16 if widen else pre["sew"]
        dfmt = C.FP32 if widen else fmt
        dw = C.FMT_WIDTH[dfmt]
        fw = FMT_BITS[dfmt][1]
        mag = (1 << (dw - 1)) - 1
        min_normal = 1 << fw
        unit = "FMA" if cls == C.CLS_FMA else "DIV"
        vb = self.g.vreg_bytes

        def elem(reg, i, width):
            nb = width // 8
            off = reg * vb + i * nb
            return int.from_bytes(old[off:off + nb], "little")

        sval = (frame[1] if len(frame) > 1 else 0) & ((1 << sw) - 1)
        for i in range(pre["vl"]):
            r = model.get_elem(vd, i, dw) & mag
            if r > min_normal:
                continue  # normal above the smallest normal, infinity or NaN
            a = sval if vscal else elem(vs1, i, sw)
            b = elem(vs2, i, sw)
            if unit == "FMA":
                d = elem(vd, i, dw)
                if widen:
                    fn = lambda m: F.fma_funct_widen(fmt, funct, a, b, d, m)  # noqa: E731
                else:
                    fn = lambda m: F.fma_funct(fmt, funct, a, b, d, m)  # noqa: E731
            else:
                fn = lambda m: DivClass.elem(funct, fmt, a, b, m)  # noqa: E731
            res, fl = fn(rm)
            if fl & C.UF:
                self.hit("tininess", f"{unit}.tiny_inexact")
            elif 0 < (res & mag) < min_normal and not fl & C.NX:
                self.hit("tininess", f"{unit}.tiny_exact")
            elif (res & mag) == min_normal and fl & C.NX:
                rz, _ = fn(C.RTZ)
                if (rz & mag) < min_normal:
                    self.hit("tininess", f"{unit}.round_up_to_min_normal")

    def _unit_stride(self, cls, base, vl, sew):
        bb = self.g.beat_bytes
        nb = sew // 8
        what = "LOAD" if cls == C.CLS_LOAD else "STORE"
        off = base % bb
        ocls = ("beat_aligned" if off == 0 else "elem_aligned" if base % nb == 0
                else "byte_offset")
        nbytes = vl * nb
        beats = (off + nbytes + bb - 1) // bb
        lcls = ("within_one_beat" if beats == 1 else "one_burst"
                if beats <= AXI_BURST_BEATS else "several_bursts")
        self.hit("unit_stride_access", f"{what}.{ocls}.{lcls}")
        if (base & ~0xFFF) != ((base + nbytes - 1) & ~0xFFF):
            self.hit("unit_stride_4k_crossing", what)

    def write(self):
        with open(self.path, "w", encoding="utf-8") as f:
            json.dump({"points": self.counts, "unmeasured": UNMEASURED}, f, indent=1,
                      sort_keys=True)
