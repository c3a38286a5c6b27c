#!/usr/bin/env python3
"""Build and run the issue and FMA-pipe unit tests in both shipped
configurations (CONFIG 0 edge-inference, 1 safety-monitor). Arguments: test
names and/or configuration numbers; none runs everything. Exits non-zero when
a build fails or any test fails."""

import pathlib
import sys

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TEST_DIR = pathlib.Path(__file__).resolve().parent
TOP = "ogv_issue_tb"
TESTS = {"test_issue_smoke": 20, "test_issue_random": 21, "test_issue_latency": 22,
         "test_issue_kernel": 23, "test_issue_fp16": 24, "test_issue_flush": 25,
         "test_issue_mix": 26, "test_issue_fwd": 27, "test_issue_reset": 28}
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
# The runner hands sys.path to the simulator's Python: the harness imports the
# reference model arithmetic from dv/model.
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(TEST_DIR))


def file_list(rel):
    """Paths of a .f file list (one path per line, // comments)."""
    out = []
    for line in (ROOT / rel).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            out.append(ROOT / line)
    return out


def sources():
    pkg = [ROOT / "rtl/pkg/ogv_pkg.sv"] + sorted((ROOT / "rtl/pkg").glob("ogv_*_if.sv"))
    pkg += [ROOT / "rtl/safety/ogv_safety_pkg.sv"]  # the pipe's injection request type
    out = pkg
    for rel in ["rtl/common/common.f", "rtl/fma/lane.f", "rtl/issue/issue.f", "rtl/fma/pipe.f",
                "rtl/common/chk/chk.f", "rtl/issue/issue_chk.f"]:
        out += file_list(rel)
    return out + [TEST_DIR / "ogv_issue_tb.sv"]


def main():
    args = sys.argv[1:]
    only = [a for a in args if not a.isdigit()]
    configs = [int(a) for a in args if a.isdigit()] or [0, 1]
    failed = []
    runner = get_runner("verilator")
    for config in configs:
        build_dir = ROOT / "build" / "issue" / f"cfg{config}"
        runner.build(
            sources=sources(),
            hdl_toplevel=TOP,
            build_dir=build_dir,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                        "--x-initial", "unique", "-j", "2", "-CFLAGS", "-O0"],
            parameters={"CONFIG": config},
            always=True,
        )
        for test, seed0 in TESTS.items():
            if only and test not in only:
                continue
            seed = seed0 + 100 * config
            xml = build_dir / f"{test}.xml"
            run_dir = build_dir / "run"
            run_dir.mkdir(parents=True, exist_ok=True)
            try:
                runner.test(
                    hdl_toplevel=TOP,
                    test_module=test,
                    build_dir=build_dir,
                    test_dir=run_dir,
                    seed=seed,
                    results_xml=str(xml),
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    extra_env={"OGV_CONFIG": str(config)},
                )
                ntests, nfail = get_results(xml)
            except Exception as exc:  # a simulation that cannot run is a failure
                print(f"issue: CONFIG={config} {test}: {exc}")
                ntests, nfail = 1, 1
            if ntests == 0 or nfail:
                failed.append(f"CONFIG={config} {test}")
    for f in failed:
        print(f"issue: FAIL {f}")
    print("issue: PASS" if not failed else "issue: FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
