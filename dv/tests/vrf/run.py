#!/usr/bin/env python3
"""Build and run the VRF and writeback testbench in both shipped
configurations (CONFIG 0 edge-inference, 1 safety-monitor with forced macros).
Exits non-zero when a build fails or any test fails."""

import os
import pathlib
import sys

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TEST_DIR = pathlib.Path(__file__).resolve().parent
TOP = "ogv_vrf_tb_top"
TESTS = ["test_vrf_clear", "test_vrf_random", "test_vrf_tail", "test_vrf_arb", "test_vrf_ecc"]
SEEDS = {"test_vrf_clear": 11, "test_vrf_random": 12, "test_vrf_tail": 13,
         "test_vrf_arb": 14, "test_vrf_ecc": 15}
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2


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
    lists = ["rtl/common/common.f", "rtl/common/macro_models.f", "rtl/vrf/vrf.f",
             "rtl/wb/wb.f", "rtl/vrf/vrf_chk.f", "rtl/wb/wb_chk.f"]
    out = pkg
    for rel in lists:
        out += file_list(rel)
    return out + [ROOT / "dv/assert/ogv_assert_ctl.sv", TEST_DIR / "ogv_vrf_tb_top.sv"]


def main():
    # Arguments: test names and/or configuration numbers; none runs everything.
    args = sys.argv[1:]
    only = [a for a in args if not a.isdigit()]
    configs = [int(a) for a in args if a.isdigit()] or [0, 1]
    failed = []
    runner = get_runner("verilator")
    for config in configs:
        build_dir = ROOT / "build" / "vrf" / f"cfg{config}"
        runner.build(
            sources=sources(),
            hdl_toplevel=TOP,
            build_dir=build_dir,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                        "--x-initial", "unique"],
            parameters={"CONFIG": config},
            always=True,
        )
        for test in TESTS:
            if only and test not in only:
                continue
            seed = SEEDS[test] + 100 * config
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
                    extra_env={"OGV_CONFIG": str(config),
                               "PYTHONPATH": os.pathsep.join(
                                   [str(TEST_DIR), os.environ.get("PYTHONPATH", "")])},
                )
                ntests, nfail = get_results(xml)
            except Exception as exc:  # a simulation that cannot run is a failure
                print(f"vrf: CONFIG={config} {test}: {exc}")
                ntests, nfail = 1, 1
            if ntests == 0 or nfail:
                failed.append(f"CONFIG={config} {test}")
    for f in failed:
        print(f"vrf: FAIL {f}")
    print("vrf: PASS" if not failed else "vrf: FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
