#!/usr/bin/env python3
"""Builds and runs the register-block and safety-manager tests (cocotb +
Verilator) for both shipped configurations.

Usage: run.py [test ...]   (default: all). Build folders: build/common/regs/.
Exits non-zero when any test fails, errors or does not run.
"""

import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "common" / "regs"


def file_list(rel: str):
    out = []
    for line in (ROOT / rel).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            out.append(ROOT / line)
    return out


PKG = [ROOT / "rtl" / "pkg" / f for f in
       ("ogv_pkg.sv", "ogv_axil_if.sv", "ogv_regs_if.sv", "ogv_fault_if.sv")]
SOURCES = (PKG + file_list("rtl/common/common.f") + file_list("rtl/common/chk/chk.f")
           + file_list("rtl/regs/regs.f") + [HERE / "hdl" / "ogv_regs_tb.sv"])
TESTS = [
    "test_regs_id", "test_regs_rw", "test_regs_traffic", "test_regs_shadow", "test_regs_irq",
    "test_safety", "test_regs_status",
]


def main(argv):
    tests = [t for t in TESTS if not argv or t in argv]
    bad = []
    for config in (0, 1):
        build_dir = BUILD / f"cfg{config}"
        runner = get_runner("verilator")
        try:
            runner.build(
                sources=SOURCES,
                hdl_toplevel="ogv_regs_tb",
                build_dir=build_dir,
                build_args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                            "--x-initial", "unique", "-j", "2", "--timescale", "1ns/1ps"],
                parameters={"CONFIG": config, "NRES": 2},
                always=True,
            )
        except Exception as exc:
            print(f"ERROR build cfg{config}: {exc}")
            bad.append(f"cfg{config}:build")
            continue
        for test in tests:
            try:
                results = runner.test(
                    hdl_toplevel="ogv_regs_tb",
                    test_module=test,
                    build_dir=build_dir,
                    test_dir=HERE,
                    results_xml=str(build_dir / f"{test}.xml"),
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{11 + config}"],
                )
                total, failed = get_results(results)
                ok = total > 0 and failed == 0
            except Exception as exc:
                print(f"ERROR {test} cfg{config}: {exc}")
                ok = False
            print(f"{'PASS' if ok else 'FAIL'} {test} cfg{config}")
            if not ok:
                bad.append(f"{test}:cfg{config}")
    n = 2 * len(tests)
    print(f"{n - len(bad)}/{n} passed")
    if bad:
        print("failed: " + " ".join(bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
