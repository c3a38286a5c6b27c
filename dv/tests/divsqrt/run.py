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
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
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
              "test_div_flush", "test_div_latency", "test_div_residue", "test_div_reset",
              "test_div_overlap", "test_div_early_exit", "test_div_dependent",
              "test_div_overlap_flush", "test_div_overlap_residue", "test_div_overlap_bp"],
    "pkg": ["ogv_pkg.sv"],
    "lists": DESIGN_LISTS,
    "pythonpath": [HERE, DV],
    "build": "divsqrt",
}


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
    args = unit_runner.core_arg_parser(__doc__.splitlines()[0], BENCH["build"], "--elems",
                                       "random elements per format and operation").parse_args()
    n = args.elems or (FULL_ELEMS if args.full else CI_ELEMS)
    env = {"DIV_RANDOM_ELEMS": str(n), "DIV_CASES_DIR": str(DV / "tests" / "cases" / "divsqrt")}
    return unit_runner.run_core_bench(
        BENCH, args, env, "DIV_SUMMARY_DIR",
        f"== lane bench ({n} random elements per format and operation)", summary)


if __name__ == "__main__":
    sys.exit(main())
