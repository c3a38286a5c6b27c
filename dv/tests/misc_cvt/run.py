#!/usr/bin/env python3
"""Runner of the converter bench (ogv_misc_cvt).

Runs the self-test of the model's DIV and MISC parts (pytest, JUnit results
in <build>/model), then builds the converter in its wrapper ogv_misc_cvt_tb
with the shared unit runner (Verilator, assertions on, random initial state;
the converter is configuration-free, so one build), runs every test module,
prints per conversion pair the conversions checked and mismatches, and exits
non-zero on any failure, including a build or simulation that does not run
or a test that records no result.

    python dv/tests/misc_cvt/run.py           CI mode: 2,000 random conversions per pair
    python dv/tests/misc_cvt/run.py --full    100,000 random conversions per pair

The FP8 pairs (test_cvt_fp8) take the same count per pair and SAT value,
beside their exhaustive widening and narrowing boundary values.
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

CI_PER_PAIR = 2_000
FULL_PER_PAIR = 100_000
# the design file lists (paths from the repository root) and their
# prerequisites; the core has no bound checker of its own (the unit's
# checker binds to the unit, which this bench does not build)
DESIGN_LISTS = ["rtl/common/common.f", "rtl/fma/lane.f", "rtl/misc/misc.f"]

BENCH = {
    "here": HERE,
    "toplevel": "ogv_misc_cvt_tb",
    "tests": ["test_cvt_directed", "test_cvt_random", "test_cvt_pipeline", "test_cvt_residue",
              "test_cvt_fp8"],
    "pkg": ["ogv_pkg.sv"],
    "lists": DESIGN_LISTS,
    "pythonpath": [HERE, DV],
    "build": "misc_cvt",
}


def summary(summary_dir):
    conv, mism, proto = {}, {}, 0
    checked, res_err = {}, 0
    found = []
    for f in sorted(summary_dir.glob("*.json")):
        d = json.loads(f.read_text())
        found.append(f.stem)
        proto += d["protocol_errors"]
        res_err += d.get("residue_errors", 0)
        for k, v in d.get("checked", {}).items():
            checked[k] = checked.get(k, 0) + v
        for k, v in d["conv"].items():
            conv[k] = conv.get(k, 0) + v
        for k, v in d["mismatches"].items():
            mism[k] = mism.get(k, 0) + v
    print("== per conversion pair (all tests)")
    print(f"{'pair':12} {'conversions':>11} {'mismatches':>10}")
    for k in sorted(conv):
        print(f"{k:12} {conv[k]:11d} {mism.get(k, 0):10d}")
    print(f"pairs: {len(conv)}, conversions: {sum(conv.values())}, mismatches: "
          f"{sum(mism.values())}, protocol errors (latency, spurious, missing): {proto}")
    print("conversions checked per residue checker: "
          + (", ".join(f"{k} {v}" for k, v in checked.items()) or "none")
          + f"; residue errors without an injection: {res_err}")
    print(f"tests reporting counts: {', '.join(found) or 'none'}")


def main():
    args = unit_runner.core_arg_parser(__doc__.splitlines()[0], BENCH["build"], "--per-pair",
                                       "random conversions per pair").parse_args()
    n = args.per_pair or (FULL_PER_PAIR if args.full else CI_PER_PAIR)
    env = {"CVT_RANDOM_PER_PAIR": str(n), "CVT_CASES_DIR": str(DV / "tests" / "cases" / "misc_cvt")}
    return unit_runner.run_core_bench(
        BENCH, args, env, "CVT_SUMMARY_DIR",
        f"== converter bench ({n} random conversions per pair)", summary)


if __name__ == "__main__":
    sys.exit(main())
