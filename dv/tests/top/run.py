#!/usr/bin/env python3
"""Build ogv_top with Verilator (assertions on: the design's bound checkers of
rtl/ogv_chk.f and the AXI protocol checkers of dv/assert) once per shipped
configuration and run the top-level tests on it, each test in a simulator
process of its own (a hang or crash stays local), several at once.

  run.py [--quick | --long] [--coverage] [--config 0|1] [--tests a,b] [--seed N] [--jobs N]

--quick (default) runs the whole suite once per configuration on fixed seeds;
--long repeats the random tests on more seeds with longer runs. Exits non-zero
when any test fails or cannot run. A test whose case exists in one
configuration only (ONE_CONFIG, with its reason) runs only there; the run
prints that it is not run in the other, and naming it there with --tests
fails. The simulations of both configurations
wait in one queue and start longest first, by the durations table
durations.tsv beside this script (durations.py writes it from a run's
result files); a test without a row counts as the longest in the table.

--coverage builds each configuration with Verilator's line and branch
coverage and the checkers' cover properties (--coverage-line --coverage-user,
no toggle coverage) into build/dv/covN and runs the same tests there; each
simulation writes its coverage.dat and its counted cover points
(cover_points.json) into its own test folder, where dv/coverage/report.py
collects them (make coverage)."""

import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent.parent
ROOT = DV.parent
sys.path.insert(0, str(HERE.parent))
import unit_runner as ur  # noqa: E402
import durations  # noqa: E402  (beside this script)

# the simulator's Python imports the model and the environment from dv/
ur.add_path(DV)

QUICK_SEEDS = {0: [11], 1: [12]}
# --long: 20 seeds per configuration (11, 21, ... 201 and 12, 22, ... 202)
LONG_SEEDS = {0: list(range(11, 211, 10)), 1: list(range(12, 212, 10))}
# tests repeated on every seed in --long; the others run once
RANDOM_TESTS = {"test_random_mix", "test_random_mix_notrap", "test_fma_fp32", "test_fma_fp64",
                "test_ldst_unit", "test_random_mix_div_misc", "test_div_fp", "test_misc_cvt_fp",
                "test_misc_cvt_int", "test_random_mix_lcmp", "test_flush_wr_bp",
                "test_flush_wr_chain", "test_random_mix_seg", "test_seg_unit",
                "test_seg_strided", "test_random_mix_red", "test_random_mix_fp8"}
# tests whose case exists in one configuration only, with the reason; the
# other configuration does not run them, and naming one there fails
ONE_CONFIG = {
    "test_ecc_report_after_save": (0, "the case needs a lane word wholly past VL 2 in a "
                                      "written beat: more than one lane per beat"),
    "test_ecc_report_save_nx": (0, "the case needs a lane word wholly past VL 2 in a "
                                   "written beat: more than one lane per beat"),
}
# OGV_DV_BUILD moves the build folders (several people can build at once)
BUILD_ROOT = Path(os.environ.get("OGV_DV_BUILD", str(ROOT / "build" / "dv"))).resolve()
# compile jobs of each of the two builds when --jobs allows (see main)
TOP_BUILD_JOBS = 4
CHECKERS = ["dv/assert/ogv_assert_ctl.sv", "dv/assert/ogv_axis_chk.sv",
            "dv/assert/ogv_axi4_chk.sv", "dv/assert/ogv_axil_chk.sv", "dv/assert/top_bind.sv"]
ARGS = ["--timescale", "1ns/1ps", "-Wno-lint", "-Wno-style"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def all_tests():
    return sorted(p.stem for p in HERE.glob("test_*.py"))


def design(config, standin=None, filelist=None, coverage=False):
    """(sources, includes, build folder, extra arguments) of one configuration."""
    if standin:
        srcs, incs = ur.sources_of(["rtl/pkg/ogv_pkg.sv", standin])
        return srcs + ur.sources_of(CHECKERS)[0], incs, BUILD_ROOT / f"standin{config}", \
            ARGS + ["--timing"]
    flist = Path(filelist).resolve() if filelist else ROOT / "rtl" / "ogv_top.f"
    if not flist.exists():
        raise SystemExit(f"cannot run: {flist} does not exist")
    # the design's bound checkers need the RTL hierarchy: not with another list
    lists = [flist] if filelist else [flist, ROOT / "rtl" / "ogv_chk.f"]
    srcs, incs = ur.sources_of((), lists)
    srcs += ur.sources_of(CHECKERS)[0]
    if coverage:
        return srcs, incs, BUILD_ROOT / f"cov{config}", ARGS + COVERAGE_ARGS
    bdir = BUILD_ROOT / (f"alt{config}" if filelist else f"cfg{config}")
    return srcs, incs, bdir, ARGS


def model_selftest():
    """The reference model's self-test (dv/model/test_model.py, test_reduce.py
    and the FP8 part's test_fp8.py, pytest): the
    model is checked against softfloatpy and ml-dtypes before it checks the
    design. Returns PASS or FAIL; JUnit results in <build>/model."""
    out = BUILD_ROOT / "model"
    out.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={out / 'results.xml'}", str(DV / "model" / "test_model.py"),
           str(DV / "model" / "test_reduce.py"), str(DV / "model" / "test_fp8.py")]
    r = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (out / "pytest.log").write_text(r.stdout + r.stderr)
    return "PASS" if r.returncode == 0 else f"FAIL (pytest exit {r.returncode})"


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("--quick", action="store_true")
    ap.add_argument("--long", action="store_true")
    ap.add_argument("--config", type=int, choices=[0, 1], action="append")
    ap.add_argument("--tests", default="")
    ap.add_argument("--seed", type=int)
    ap.add_argument("--units", default=os.environ.get("OGV_UNITS", "FMA,DIV,MISC,LOAD,STORE"))
    ap.add_argument("--ls-functs", default=os.environ.get("OGV_LS_FUNCTS", "0"))
    ap.add_argument("--reuse-build", action="store_true",
                    help="keep an existing build when its sources did not change")
    ap.add_argument("--filelist", help="another file list than rtl/ogv_top.f")
    ap.add_argument("--standin", help="behavioural stand-in top (environment bring-up)")
    ap.add_argument("--coverage", action="store_true",
                    help="coverage build (build/dv/covN); each test writes coverage.dat "
                         "and cover_points.json")
    a = ap.parse_args()
    if a.coverage and (a.standin or a.filelist):
        print("--coverage measures the design of rtl/ogv_top.f: no --standin or --filelist")
        return 1
    os.environ.setdefault("HOME", "/tmp")
    tests = [t for t in a.tests.split(",") if t] or all_tests()
    unknown = [t for t in tests if t not in all_tests()]
    if unknown:
        print(f"unknown test(s): {' '.join(unknown)}")
        return 1
    # Expected seconds per simulation, longest started first (durations.tsv,
    # written by durations.py from a run's result files). A test without a
    # row counts as the longest known, so that it starts early.
    cost = durations.read_table()
    unknown_cost = max(cost.values(), default=0.0)
    # The two builds start the longest chain of work (every simulation waits
    # for them): with slots enough for both, each compiles with up to four
    # jobs (Verilator then splits its code into as many compile units).
    build_jobs = max(ur.BUILD_JOBS, min(TOP_BUILD_JOBS, a.jobs // 2))
    builds = []
    for cfg in a.config or [0, 1]:
        named = [t for t in a.tests.split(",") if t]
        wrong = [t for t in named if ONE_CONFIG.get(t, (cfg,))[0] != cfg]
        if wrong:
            for t in wrong:
                print(f"{t} cannot run in CONFIG {cfg}: {ONE_CONFIG[t][1]}")
            return 1
        for t in tests:
            if ONE_CONFIG.get(t, (cfg,))[0] != cfg:
                print(f"CONFIG={cfg}: {t} not run here ({ONE_CONFIG[t][1]})")
        cfg_tests = [t for t in tests if ONE_CONFIG.get(t, (cfg,))[0] == cfg]
        srcs, incs, bdir, args = design(cfg, a.standin, a.filelist, a.coverage)
        seeds = [a.seed] if a.seed is not None else (LONG_SEEDS if a.long else QUICK_SEEDS)[cfg]
        sims = []
        for k, seed in enumerate(seeds):
            for t in cfg_tests if k == 0 else [t for t in cfg_tests if t in RANDOM_TESTS]:
                env = {"OGV_CONFIG": str(cfg), "OGV_SEED": str(seed), "OGV_UNITS": a.units,
                       "OGV_LS_FUNCTS": a.ls_functs}
                if a.long:
                    env["OGV_ITER"] = "2000"
                if a.coverage:
                    env["OGV_COVER_FILE"] = "cover_points.json"
                sims.append(ur.Sim(f"seed={seed} {t}", [t], bdir / f"s{seed}" / t, seed=seed,
                                   env=env, cost=cost.get((cfg, t), unknown_cost)))
        builds.append(ur.Build(f"CONFIG={cfg}", "ogv_top", srcs, bdir, sims, incs,
                               {"CONFIG": cfg}, args, always=not a.reuse_build,
                               jobs=build_jobs))
    selftest = None
    with ThreadPoolExecutor(max_workers=1) as ex:
        if not a.tests and not a.standin:
            selftest = ex.submit(model_selftest)
        t0 = time.monotonic()
        ur.run_builds(builds, a.jobs, "top", final=False)
        if selftest is not None:
            v = selftest.result()
            print(f"{'PASS' if v == 'PASS' else 'FAIL'} model self-test: {v}", flush=True)
            if v != "PASS":
                print("top: FAIL model self-test")
                ur.problem("top: model self-test failed")
    print(f"top: wall time {time.monotonic() - t0:.0f} s ({a.jobs} simulations at once)")
    return ur.verdict()


if __name__ == "__main__":
    sys.exit(main())
