#!/usr/bin/env python3
"""Runner of the divide and square-root lane bench (ogv_div_lane).

Runs the self-test of the model's DIV and MISC parts (pytest, JUnit results
in <build>/model), then builds the lane in its wrapper ogv_div_lane_tb with
the shared unit runner (Verilator, assertions on, random initial state; the
lane is configuration-free, so one build), runs every test module, prints
per format and operation the elements checked, mismatches and latencies, and
exits non-zero on any failure, including a build or simulation that does not
run or a test that records no result.

    python dv/tests/divsqrt/run.py           CI mode: 3,000 random elements per format and operation
    python dv/tests/divsqrt/run.py --full    100,000 random elements per format and operation
"""

import json
import os
import pathlib
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
REPO = DV.parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(DV))
sys.path.insert(0, str(HERE))

import unit_runner  # noqa: E402

CI_ELEMS = 3_000
FULL_ELEMS = 100_000
# the design file lists (paths from the repository root) and their
# prerequisites; the core has no bound checker of its own (the unit's
# checker binds to the unit, which this bench does not build)
DESIGN_LISTS = ["rtl/common/common.f", "rtl/fma/lane.f", "rtl/divsqrt/divsqrt.f"]

BENCH = {
    "here": HERE,
    "toplevel": "ogv_div_lane_tb",
    "tests": ["test_div_directed", "test_div_random", "test_div_backpressure",
              "test_div_flush", "test_div_latency", "test_div_residue", "test_div_reset"],
    "pkg": ["ogv_pkg.sv"],
    "lists": DESIGN_LISTS,
    "pythonpath": [HERE, DV],
    "build": "divsqrt",
}


def model_selftest(build):
    out = build / "model"
    out.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={out / 'results.xml'}", str(DV / "model" / "test_div_misc.py")]
    r = subprocess.run(cmd, cwd=REPO, capture_output=True, text=True)
    (out / "pytest.log").write_text(r.stdout + r.stderr)
    print(r.stdout.strip().splitlines()[-1] if r.stdout.strip() else "pytest: no output")
    return r.returncode == 0


def summary(summary_dir):
    elems, mism, lat = {}, {}, {}
    found = []
    for f in sorted(summary_dir.glob("*.json")):
        d = json.loads(f.read_text())
        found.append(f.stem)
        for k, v in d["elems"].items():
            elems[k] = elems.get(k, 0) + v
        for k, v in d["mismatches"].items():
            mism[k] = mism.get(k, 0) + v
        for k, (mn, mx, sm, n) in d["latency"].items():
            o = lat.setdefault(k, [mn, mx, 0, 0])
            o[0], o[1], o[2], o[3] = min(o[0], mn), max(o[1], mx), o[2] + sm, o[3] + n
    print("== per format and operation (all tests; latency in cycles, acceptance to valid)")
    print(f"{'format.op':12} {'elements':>9} {'mismatch':>9} {'lat min':>8} {'max':>5} "
          f"{'mean':>7}")
    for k in sorted(set(elems) | set(lat)):
        mn, mx, sm, n = lat.get(k, [0, 0, 0, 0])
        print(f"{k:12} {elems.get(k, 0):9d} {mism.get(k, 0):9d} {mn:8d} {mx:5d} "
              f"{sm / n if n else 0:7.2f}")
    print(f"tests reporting counts: {', '.join(found) or 'none'}")


def main():
    ap = unit_runner.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("--full", action="store_true", help="long random run")
    ap.add_argument("--elems", type=int, help="random elements per format and operation")
    ap.add_argument("--build", default=str(REPO / "build" / "divsqrt"))
    ap.add_argument("--root", default=str(REPO),
                    help="tree that holds rtl/ (default: this repository)")
    args = ap.parse_args()
    root = pathlib.Path(args.root).resolve()
    unit_runner.REPO = root
    t0 = time.monotonic()
    build = pathlib.Path(args.build).resolve()
    fails = []
    print("== model self-test (DIV and MISC parts)")
    if not model_selftest(build):
        fails.append("model self-test failed")
        unit_runner.problem("model self-test failed (pytest, results in <build>/model)")
    summary_dir = build / "summary"
    for f in summary_dir.glob("*.json"):
        f.unlink()
    os.environ["DIV_RANDOM_ELEMS"] = str(args.elems or (FULL_ELEMS if args.full else CI_ELEMS))
    os.environ["DIV_CASES_DIR"] = str(DV / "tests" / "cases" / "divsqrt")
    os.environ["DIV_SUMMARY_DIR"] = str(summary_dir)
    print(f"== lane bench ({os.environ['DIV_RANDOM_ELEMS']} random elements per format "
          f"and operation)")
    unit_runner.add_path(*BENCH["pythonpath"])
    try:
        if unit_runner.run_builds([unit_runner.bench_build(BENCH, 0, build)], args.jobs,
                                  BENCH["build"], final=False):
            fails.append("bench failures (listed above)")
    except Exception as exc:  # a build that does not complete is a failure
        unit_runner.problem(f"build or run did not complete: {type(exc).__name__}: {exc}")
        fails.append("build or run did not complete")
    summary(summary_dir)
    print(f"time: {time.monotonic() - t0:.0f} s")
    if fails:
        print("FAIL: " + "; ".join(fails))
    return unit_runner.verdict()


if __name__ == "__main__":
    sys.exit(main())
