#!/usr/bin/env python3
"""Builds and runs every common-cell unit test (cocotb + Verilator).

Usage: run.py [name ...]   (default: all). Build folders: build/common/tests/.
Exits non-zero when any test fails, errors or does not run.
"""

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "common" / "tests"


def file_list(rel: str):
    """Source files of a .f list (paths from the repository root)."""
    out = []
    for line in (ROOT / rel).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            out.append(ROOT / line)
    return out


CELLS = file_list("rtl/common/common.f") + file_list("rtl/common/macro_models.f")
CHECKERS = file_list("rtl/common/chk/chk.f")
HDL = HERE / "hdl"

# name, top level, test module(s), parameters, extra sources
CASES = [
    ("comb", "ogv_comb_tb", ["test_secded", "test_residue15", "test_lzc"], {},
     [HDL / "ogv_comb_tb.sv"]),
    ("fifo_d5", "ogv_fifo", "test_fifo", {"WIDTH": 12, "DEPTH": 5}, []),
    ("fifo_d1", "ogv_fifo", "test_fifo", {"WIDTH": 8, "DEPTH": 1}, []),
    ("fifo_ram_d7", "ogv_fifo_ram", "test_fifo", {"WIDTH": 16, "DEPTH": 7}, []),
    ("fifo_ram_d1", "ogv_fifo_ram", "test_fifo", {"WIDTH": 16, "DEPTH": 1}, []),
    ("fifo_ram_macro", "ogv_fifo_ram", "test_fifo",
     {"WIDTH": 64, "DEPTH": 16, "FORCE_MACRO": 1}, []),
    ("fifo_ram_big", "ogv_fifo_ram", "test_fifo", {"WIDTH": 64, "DEPTH": 96}, []),
    ("ram_1rw_flop", "ogv_ram_1rw", "test_ram", {"WIDTH": 32, "DEPTH": 24}, []),
    ("ram_1rw_macro", "ogv_ram_1rw", "test_ram",
     {"WIDTH": 40, "DEPTH": 100, "FORCE_MACRO": 1}, []),
    ("ram_1rw_big", "ogv_ram_1rw", "test_ram", {"WIDTH": 256, "DEPTH": 128}, []),
    ("ram_1wnr_flop", "ogv_ram_1wnr", "test_ram",
     {"WIDTH": 72, "DEPTH": 32, "NREAD": 4}, []),
    ("ram_1wnr_macro", "ogv_ram_1wnr", "test_ram",
     {"WIDTH": 72, "DEPTH": 32, "NREAD": 4, "FORCE_MACRO": 1}, []),
    ("ram_1wnr_rows", "ogv_ram_1wnr", "test_ram",
     {"WIDTH": 64, "DEPTH": 200, "NREAD": 2}, []),
    ("arb", "ogv_arb_tb", "test_arb", {}, [HDL / "ogv_arb_tb.sv"]),
    ("credit_m6", "ogv_credit", "test_credit", {"MAX": 6, "INIT": 6}, []),
    ("credit_m8_i0", "ogv_credit", "test_credit", {"MAX": 8, "INIT": 0}, []),
    ("sync", "ogv_sync_tb", "test_sync", {}, [HDL / "ogv_sync_tb.sv"]),
]


def run_case(name, top, module, params, extra):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=CELLS + CHECKERS + extra,
        hdl_toplevel=top,
        build_dir=build_dir,
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                    "--x-initial", "unique", "-j", "2", "--timescale", "1ns/1ps"],
        parameters=params,
        always=True,
    )
    results = runner.test(
        hdl_toplevel=top,
        test_module=module,
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    total, failed = get_results(results)
    expected = len(module) if isinstance(module, list) else 1  # one test per module
    if total != expected:
        print(f"{name}: {total} tests ran, {expected} expected")
        failed = max(failed, 1)
    return total, failed


def main(argv):
    sys.path.insert(0, str(HERE))
    os.environ["PYTHONPATH"] = str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")
    selected = [c for c in CASES if not argv or c[0] in argv]
    bad = []
    for case in selected:
        try:
            total, failed = run_case(*case)
        except Exception as exc:  # a build or simulator failure is a failure
            print(f"ERROR {case[0]}: {exc}")
            bad.append(case[0])
            continue
        ok = total > 0 and failed == 0
        print(f"{'PASS' if ok else 'FAIL'} {case[0]}: {total - failed}/{total}")
        if not ok:
            bad.append(case[0])
    print(f"{len(selected) - len(bad)}/{len(selected)} passed")
    if bad:
        print("failed: " + " ".join(bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
