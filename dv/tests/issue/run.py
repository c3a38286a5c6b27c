#!/usr/bin/env python3
"""Build and run the issue and FMA-pipe unit tests in both shipped
configurations (CONFIG 0 edge-inference, 1 safety-monitor), each test in a
simulation of its own. Arguments: test names and/or configuration numbers;
none runs everything; --jobs N simulations at once. Exits non-zero when a
build fails or any test fails."""

import pathlib
import sys

TEST_DIR = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(TEST_DIR.parent))
import unit_runner as ur  # noqa: E402

ROOT = ur.REPO
TOP = "ogv_issue_tb"
TESTS = {"test_issue_smoke": 20, "test_issue_random": 21, "test_issue_latency": 22,
         "test_issue_kernel": 23, "test_issue_fp16": 24, "test_issue_flush": 25,
         "test_issue_mix": 26, "test_issue_fwd": 27, "test_issue_reset": 28}
# the harness imports the reference model arithmetic from dv/model
ur.add_path(ROOT / "dv", TEST_DIR)


def sources():
    pkg = ["rtl/pkg/ogv_pkg.sv"] + sorted(
        str(p.relative_to(ROOT)) for p in (ROOT / "rtl/pkg").glob("ogv_*_if.sv"))
    pkg += ["rtl/safety/ogv_safety_pkg.sv"]  # the pipe's injection request type
    srcs, _ = ur.sources_of(pkg, ["rtl/common/common.f", "rtl/fma/lane.f",
                                  "rtl/issue/issue.f", "rtl/fma/pipe.f",
                                  "rtl/common/chk/chk.f", "rtl/issue/issue_chk.f"])
    return srcs + [TEST_DIR / "ogv_issue_tb.sv"]


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("args", nargs="*", help="test names and/or configuration numbers")
    a = ap.parse_args()
    only = [x for x in a.args if not x.isdigit()]
    configs = [int(x) for x in a.args if x.isdigit()] or [0, 1]
    builds = []
    for config in configs:
        bdir = ROOT / "build" / "issue" / f"cfg{config}"
        sims = [ur.Sim(test, [test], bdir / test, seed=seed0 + 100 * config,
                       cocotb_seed=seed0 + 100 * config, env={"OGV_CONFIG": str(config)})
                for test, seed0 in TESTS.items() if not only or test in only]
        builds.append(ur.Build(f"CONFIG={config}", TOP, sources(), bdir, sims,
                               parameters={"CONFIG": config}, args=["-CFLAGS", "-O0"]))
    return ur.run_builds(builds, a.jobs, "issue")


if __name__ == "__main__":
    sys.exit(main())
