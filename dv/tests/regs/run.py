#!/usr/bin/env python3
"""Builds and runs the register-block and safety-manager tests (cocotb +
Verilator) for both shipped configurations, each test in a simulation of its
own.

Usage: run.py [--jobs N] [test ...]   (default: all). Build folders:
build/common/regs/. Exits non-zero when any test fails, errors or does not run.
"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import unit_runner as ur  # noqa: E402

BUILD = ur.REPO / "build" / "common" / "regs"
PKG = ["rtl/pkg/" + f for f in ("ogv_pkg.sv", "ogv_axil_if.sv", "ogv_regs_if.sv",
                                "ogv_fault_if.sv", "ogv_scrub_if.sv")]
TESTS = [
    "test_regs_id", "test_regs_rw", "test_regs_traffic", "test_regs_shadow", "test_regs_irq",
    "test_safety", "test_regs_status", "test_regs_sw_map", "test_lc_regs",
    "test_regs_rst_odd", "test_regs_rst_even", "test_regs_prst_odd", "test_regs_prst_even",
]
ur.add_path(HERE)


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("tests", nargs="*")
    a = ap.parse_args()
    unknown = [t for t in a.tests if t not in TESTS]
    if unknown:
        print(f"unknown test(s): {' '.join(unknown)}")
        return 1
    tests = [t for t in TESTS if not a.tests or t in a.tests]
    srcs, _ = ur.sources_of(PKG, ["rtl/common/common.f", "rtl/common/chk/chk.f",
                                  "rtl/regs/regs.f", "rtl/regs/regs_chk.f",
                                  "rtl/safety/safety_chk.f"])
    srcs += [HERE / "hdl" / "ogv_regs_tb.sv"]
    builds = []
    for config in (0, 1):
        bdir = BUILD / f"cfg{config}"
        sims = [ur.Sim(t, [t], bdir / t, seed=11 + config) for t in tests]
        builds.append(ur.Build(f"CONFIG={config}", "ogv_regs_tb", srcs, bdir, sims,
                               parameters={"CONFIG": config, "NRES": 2},
                               args=["--timescale", "1ns/1ps"]))
    return ur.run_builds(builds, a.jobs, "regs")


if __name__ == "__main__":
    sys.exit(main())
