#!/usr/bin/env python3
"""Gate-level test of a synthesized ogv_top in Icarus (test plan, Gate-level
netlist test): compiles the netlist files with the standard-cell models and
the macro simulation models (iverilog -g2012) and runs test_gls.py on them
with cocotb (test_reset_x, test_cmd_sequence, then test_red_sequence, in one
simulation).

  run.py --netlist FILE [FILE...] --cells FILE[,FILE...] [--build DIR]
  run.py --netlist FILE --rtl [--build DIR]

The netlist files are linked under ogv_top: one flat netlist, or the glue's
netlist of the unit-by-unit synthesis (module ogv_top) and every unit's
netlist (syn/run_gls.sh). --netlist may be given more than once. Two files
that define the same module fail the run (Icarus would stop on it later, or
one definition would hide the other).
With --rtl the file is the RTL model that syn/run_gls.sh --rtl has Yosys
write from the RTL file list (no standard cells; it holds the macro models
already, and the separately compiled ones stay unused).

Exits non-zero when a file is missing, the compile fails, a test fails or
the result file does not list every test."""

import argparse
import re
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent.parent
ROOT = DV.parent
sys.path.insert(0, str(HERE.parent))
import unit_runner as ur  # noqa: E402

ur.add_path(DV, HERE)

TESTS = ["test_reset_x", "test_cmd_sequence", "test_red_sequence"]
MACRO_LIST = ROOT / "rtl" / "common" / "macro_models.f"


def fail(msg):
    print(f"gls: FAIL: {msg}", flush=True)
    return 1


MODULE_RE = re.compile(r"^\s*module\s+\\?([^\s(;#]+)", re.M)


def modules_of(path):
    """Names of the modules a Verilog netlist defines."""
    return MODULE_RE.findall(path.read_text(errors="replace"))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--netlist", required=True, action="extend", nargs="+",
                    help="netlist files linked under ogv_top")
    ap.add_argument("--cells", default="", help="standard-cell model files, comma-separated")
    ap.add_argument("--rtl", action="store_true",
                    help="the file is the Yosys-written RTL model: no standard-cell models")
    ap.add_argument("--build", default=str(ROOT / "build" / "gls"))
    a = ap.parse_args()
    netlists = [Path(n) for n in a.netlist]
    for n in netlists:
        if not n.is_file():
            return fail(f"no netlist {n}")
    if len(set(n.resolve() for n in netlists)) != len(netlists):
        return fail("a netlist file is given twice")
    if a.rtl and len(netlists) != 1:
        return fail("--rtl takes one model file")
    defined = {}
    for n in netlists:
        for m in modules_of(n):
            if m in defined:
                return fail(f"module {m} defined in {defined[m]} and in {n}")
            defined[m] = n
    if "ogv_top" not in defined:
        return fail("no netlist defines ogv_top")
    cells = [Path(c) for c in a.cells.split(",") if c]
    if a.rtl and cells:
        return fail("--rtl takes no standard-cell model files")
    if not a.rtl and not cells:
        return fail("no standard-cell model file given")
    for c in cells:
        if not c.is_file():
            return fail(f"no standard-cell model file {c}")
    if not MACRO_LIST.is_file():
        return fail(f"no macro model list {MACRO_LIST.relative_to(ROOT)}")
    try:
        macros = ur.read_file_list(MACRO_LIST)[0]
    except SystemExit as exc:  # a listed file that does not exist
        return fail(str(exc))
    if not macros:
        return fail(f"no macro model listed in {MACRO_LIST.relative_to(ROOT)}")
    for m in macros:
        if not Path(m).is_file():
            return fail(f"no macro model {m}")
    build = Path(a.build).resolve()  # cocotb resolves a relative results path elsewhere
    build.mkdir(parents=True, exist_ok=True)
    from cocotb_tools import runner as cocotb_runner

    r = cocotb_runner.get_runner("icarus")
    sources = [str(n) for n in netlists] + [str(m) for m in macros] + [str(c) for c in cells]
    t0 = time.monotonic()
    try:
        r.build(sources=sources, hdl_toplevel="ogv_top", build_dir=str(build),
                build_args=["-g2012"], timescale=("1ns", "1ps"), always=True,
                log_file=str(build / "build.log"))
    except BaseException as exc:  # noqa: BLE001  a failed compile fails the target
        if isinstance(exc, KeyboardInterrupt):
            raise
        return fail(f"Icarus compile failed ({type(exc).__name__}); see {build / 'build.log'}")
    t_build = time.monotonic() - t0
    print(f"gls: compiled in {t_build:.0f} s ({len(netlists)} netlist files, "
          f"{len(cells)} cell model files, {len(macros)} macro models)", flush=True)
    xml = build / "results.xml"
    log = build / "sim.log"
    for f in (xml, log):
        if f.exists():
            f.unlink()
    t1 = time.monotonic()
    try:
        r.test(hdl_toplevel="ogv_top", test_module="test_gls", build_dir=str(build),
               test_dir=str(build), results_xml=str(xml), log_file=str(log))
    except BaseException as exc:  # noqa: BLE001  a simulator that stops is a failure
        if isinstance(exc, KeyboardInterrupt):
            raise
        print(f"gls: simulator stopped ({type(exc).__name__})")
    t_sim = time.monotonic() - t1
    for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
        if any(k in line for k in ("X check", "command sequence", "unknown", "response",
                                   "memory at", "errors", "control outputs", "scrub:",
                                   "quiesce:")):
            print("gls: " + line.strip())
    cases = ur.parse_results(xml)
    if cases is None:
        return fail(f"no result file; see {log}")
    names = {n: ok for n, ok in cases}
    bad = [t for t in TESTS if t not in names]
    if bad:
        return fail(f"tests without a result: {', '.join(bad)}; see {log}")
    for t in TESTS:
        print(f"gls: {t}: {'PASS' if names[t] else 'FAIL'}")
    print(f"gls: simulation wall time {t_sim:.0f} s (compile {t_build:.0f} s)")
    if not all(names[t] for t in TESTS):
        return fail(f"see {log}")
    print("gls: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
