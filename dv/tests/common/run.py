#!/usr/bin/env python3
"""Builds and runs every common-cell unit test (cocotb + Verilator).

Usage: run.py [--full] [name ...]   (default: every build of the mode; a
CASES name selects its own build with --full, the one CI build otherwise).

CI mode (the default) runs every test with its CI iteration counts in one
build and one simulation ("cells"): ogv_cells_tb holds the three cell
harnesses and every parameter variant of the FIFOs, RAM wrappers and credit
counter side by side. --full builds each CASES entry as its own top level
and runs the full iteration counts. Build folders:
build/common/tests/ (full) and build/common/tests/ci/ (CI mode).
Exits non-zero when any test fails, errors or does not run.
"""

import json
import os
import sys
import time
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "common" / "tests"

# At most two compile jobs (the CI machine has two cores).
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2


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

# CASES tops that ogv_cells_tb holds, with the group the tests look up there
# (tb_util.variants): the cells (one entry per variant, ports
# <variant>_<port>) and the cell harnesses (ports <name>_<port>)
HARNESS_GROUPS = {"ogv_fifo": "fifo", "ogv_fifo_ram": "fifo", "ogv_ram_1rw": "ram",
                  "ogv_ram_1wnr": "ram", "ogv_credit": "credit", "ogv_comb_tb": "comb",
                  "ogv_arb_tb": "arb", "ogv_sync_tb": "sync"}


def ci_cases():
    """The CI-mode build: every CASES entry on ogv_cells_tb, one simulation."""
    table, modules = {}, []
    for name, top, module, params, _ in CASES:
        group = HARNESS_GROUPS.get(top)
        if group is None:
            raise SystemExit(f"run.py: {name} ({top}) has no place in ogv_cells_tb")
        table.setdefault(group, []).append([name, params])
        for m in module if isinstance(module, list) else [module]:
            if m not in modules:
                modules.append(m)
    return [("cells", "ogv_cells_tb", modules, {},
             [HDL / "ogv_comb_tb.sv", HDL / "ogv_arb_tb.sv", HDL / "ogv_sync_tb.sv",
              HDL / "ogv_cells_tb.sv"],
             {"OGV_CELLS_VARIANTS": json.dumps(table)})]


def run_case(name, top, module, params, extra, env, build_root, mode):
    build_dir = build_root / name
    runner = cocotb_runner.get_runner("verilator")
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
        extra_env={"OGV_COMMON_MODE": mode, **env},
    )
    total, failed = get_results(results)
    expected = len(module) if isinstance(module, list) else 1  # one test per module
    if total != expected:
        print(f"{name}: {total} tests ran, {expected} expected")
        failed = max(failed, 1)
    return total, failed


def main(argv):
    full = "--full" in argv
    names = [a for a in argv if a != "--full"]
    sys.path.insert(0, str(HERE))
    os.environ["PYTHONPATH"] = str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")
    os.environ.pop("OGV_CELLS_VARIANTS", None)
    if full:
        cases = [c + ({},) for c in CASES]
        build_root, mode = BUILD, "full"
    else:
        cases = ci_cases()
        build_root, mode = BUILD / "ci", "ci"
    if not full:  # every CASES entry is in the one CI build
        names = ["cells" if n in [c[0] for c in CASES] else n for n in names]
    unknown = [n for n in names if n not in [c[0] for c in cases]]
    if unknown:
        print(f"unknown build(s) in {mode} mode: {' '.join(unknown)}")
        return 1
    selected = [c for c in cases if not names or c[0] in names]
    bad = []
    t0 = time.monotonic()
    for case in selected:
        t_case = time.monotonic()
        try:
            total, failed = run_case(*case, build_root, mode)
        except Exception as exc:  # a build or simulator failure is a failure
            print(f"ERROR {case[0]}: {exc}")
            bad.append(case[0])
            continue
        ok = total > 0 and failed == 0
        print(f"{'PASS' if ok else 'FAIL'} {case[0]}: {total - failed}/{total} "
              f"({time.monotonic() - t_case:.0f} s)")
        if not ok:
            bad.append(case[0])
    print(f"{len(selected) - len(bad)}/{len(selected)} passed ({mode} mode, "
          f"{time.monotonic() - t0:.0f} s)")
    if bad:
        print("failed: " + " ".join(bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
