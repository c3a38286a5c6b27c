#!/usr/bin/env python3
"""Runner of the FMA lane testbench.

Cross-checks the two references (SoftFloat and the exact-arithmetic model,
ml-dtypes for BF16), builds ogv_fma_lane with Verilator from rtl/fma/lane.f
and the shared package, with assertions on and random initial state, runs
every lane test, prints per-format counts of vectors and mismatches and
exits non-zero on any failure, including a build or simulation that does not
complete.

    python dv/tests/fma_lane/run.py            CI mode: 100,000 random triples per format
    python dv/tests/fma_lane/run.py --quick    a few thousand per format
    python dv/tests/fma_lane/run.py --triples 300000 --salt 1   a longer soak run
    --jobs N: test modules simulated at once (default 2)
    --dot-random N --dot-stride S: FDOT4 random beats per format pair and the
    stride of the operand-pair sweep (--full: 100,000 and 1, every pair)
"""

import json
import pathlib
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = pathlib.Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import model_selfcheck  # noqa: E402
import unit_runner as ur  # noqa: E402

TOPLEVEL = "ogv_fma_lane_tb"
TEST_MODULES = [
    "test_lane_directed",
    "test_lane_reset",
    "test_lane_input_bits",
    "test_lane_random",
    "test_lane_fdot4",
]
# File lists that rtl/fma/lane.f names as prerequisites (the common cells).
PREREQ_LISTS = ["rtl/common/common.f"]
CI_TRIPLES = 100_000
QUICK_TRIPLES = 3_000
CI_SELFCHECK = 4_000
QUICK_SELFCHECK = 500
SIM_SEED = 1


def collect_summaries(summary_dir):
    vectors, mismatches, early, protocol = {}, {}, {}, 0
    residue = 0
    found = []
    for f in sorted(summary_dir.glob("*.json")):
        data = json.loads(f.read_text())
        found.append(f.stem)
        for k, v in data["vectors"].items():
            vectors[k] = vectors.get(k, 0) + v
        for k, v in data["mismatches"].items():
            mismatches[k] = mismatches.get(k, 0) + v
        for k, v in data["early_mismatches"].items():
            early[k] = early.get(k, 0) + v
        protocol += data["protocol_errors"]
        # A summary without the residue count is a failure, never a zero.
        residue += data.get("residue_errors", 1)
    return found, vectors, mismatches, early, protocol, residue


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("--quick", action="store_true", help="short random test")
    ap.add_argument("--root", default=str(REPO),
                    help="tree that holds rtl/fma/lane.f and rtl/pkg (default: this repository)")
    ap.add_argument("--build", default=str(REPO / "build" / "lanetb"), help="build folder")
    ap.add_argument("--triples", type=int, default=None,
                    help="random element triples per format (overrides the mode)")
    ap.add_argument("--full", action="store_true",
                    help="long FDOT4 run: every operand pair, 100,000 random per format pair")
    ap.add_argument("--dot-random", type=int, default=None,
                    help="FDOT4 random beats per format pair (two halves each)")
    ap.add_argument("--dot-stride", type=int, default=None,
                    help="stride of the FDOT4 operand-pair sweep (1: every pair)")
    ap.add_argument("--salt", type=int, default=0,
                    help="move the random streams to other seeds (soak runs; CI uses 0)")
    args = ap.parse_args()

    t0 = time.monotonic()
    root = pathlib.Path(args.root).resolve()
    build = pathlib.Path(args.build).resolve()
    triples = args.triples or (QUICK_TRIPLES if args.quick else CI_TRIPLES)
    failed = []

    lane_f = root / "rtl" / "fma" / "lane.f"
    pkg = REPO / "rtl" / "pkg" / "ogv_pkg.sv"
    if not lane_f.is_file():
        print(f"FAIL: {lane_f.relative_to(root)} not found; the lane cannot be built")
        return 1
    sources, incdirs = [], []
    for rel in PREREQ_LISTS:
        pre = root / rel
        if not pre.is_file():
            pre = REPO / rel
        if pre.is_file():
            s, i = ur.read_file_list(pre, root=pre.parents[2])
            sources += s
            incdirs += i
    s, i = ur.read_file_list(lane_f, root=root)
    sources += [x for x in s if x not in sources]
    incdirs += i
    sources = [pkg] + [s for s in sources if s.name != pkg.name] + [HERE / "ogv_fma_lane_tb.sv"]

    summary_dir = build / "summary"
    shutil.rmtree(summary_dir, ignore_errors=True)
    env = {
        "LANE_RANDOM_TRIPLES": str(triples),
        "LANE_SEED_SALT": str(args.salt),
        "LANE_CASES_DIR": str(REPO / "dv" / "tests" / "cases" / "fma_lane"),
        "LANE_SUMMARY_DIR": str(summary_dir),
        "LANE_DOT_RANDOM": str(args.dot_random or (100_000 if args.full else
                                                   300 if args.quick else 2_000)),
        "LANE_DOT_STRIDE": str(args.dot_stride or (1 if args.full else
                                                   997 if args.quick else 97)),
        "LANE_DOT_CLASS": str(100 if args.quick else 300),
    }
    # each test module in a simulation of its own, side by side
    sims = [ur.Sim(m, [m], build / "run" / m, seed=SIM_SEED, env=env) for m in TEST_MODULES]
    lane = ur.Build("lane", TOPLEVEL, sources, build / "sim", sims, incdirs)

    # the reference cross-check runs in this process while the lane builds
    with ThreadPoolExecutor(max_workers=1) as ex:
        check = ex.submit(model_selfcheck.check,
                          QUICK_SELFCHECK if args.quick else CI_SELFCHECK)
        print("== build and simulate", flush=True)
        if ur.run_builds([lane], args.jobs, "fma_lane", final=False):
            failed.append("lane tests failed")
        print("== reference cross-check", flush=True)
        bad = check.result()
    if bad:
        failed.append(f"reference cross-check: {bad} disagreements")
        ur.problem(f"fma_lane: reference cross-check: {bad} disagreements")

    found, vectors, mismatches, early, protocol, residue = collect_summaries(summary_dir)
    print("== per-format counts (element triples, all tests; early: early_res_o mismatches)")
    print(f"{'format':8} {'vectors':>9} {'mismatches':>11} {'early':>6}")
    for label in ("FP64", "FP32", "FP16", "BF16", "W_FP16", "W_BF16",
                  "D_E4E4", "D_E4E5", "D_E5E4", "D_E5E5"):
        print(f"{label:8} {vectors.get(label, 0):9d} {mismatches.get(label, 0):11d} "
              f"{early.get(label, 0):6d}")
    print(f"protocol errors (latency, spurious or missing output): {protocol}")
    print(f"residue checker errors (every checker of both paths, every beat): {residue}")
    if residue:
        failed.append(f"{residue} residue checker errors")
        ur.problem(f"fma_lane: {residue} residue checker errors")
    print(f"tests reporting counts: {', '.join(found) or 'none'}")
    print(f"time: total {time.monotonic() - t0:.0f} s")
    if failed:
        print("FAIL: " + "; ".join(failed))
        if not ur.failed():
            # a failure of this runner's own checks: never a pass
            ur.problem("fma_lane: " + "; ".join(failed))
    else:
        print("PASS")
    return ur.verdict()


if __name__ == "__main__":
    sys.exit(main())
