#!/usr/bin/env python3
"""Builds and runs every common-cell unit test (cocotb + Verilator).

Usage: run.py [--full] [--jobs N] [name ...]   (default: every build of the mode; a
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
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import unit_runner as ur  # noqa: E402

ROOT = ur.REPO
BUILD = ROOT / "build" / "common" / "tests"

CELLS = ur.sources_of((), ["rtl/common/common.f", "rtl/common/macro_models.f"])[0]
CHECKERS = ur.sources_of((), ["rtl/common/chk/chk.f"])[0]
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
    ("sync", "ogv_sync_tb", ["test_sync", "test_sync_reset"], {}, [HDL / "ogv_sync_tb.sv"]),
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


def case_build(name, top, module, params, extra, env, build_root, mode):
    """The build of one case and its one simulation."""
    build_dir = build_root / name
    modules = module if isinstance(module, list) else [module]  # one test per module
    sim = ur.Sim(name, modules, build_dir / "run", seed=7,
                 env={"OGV_COMMON_MODE": mode, **env})
    return ur.Build(name, top, CELLS + CHECKERS + extra, build_dir, [sim], parameters=params,
                    args=["--timescale", "1ns/1ps"])


def main(argv):
    ap = ur.arg_parser("common-cell unit tests")
    ap.add_argument("--full", action="store_true")
    ap.add_argument("names", nargs="*")
    a = ap.parse_args(argv)
    full = a.full
    names = a.names
    ur.add_path(HERE)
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
    builds = [case_build(*case, build_root, mode) for case in selected]
    return ur.run_builds(builds, a.jobs, f"common ({mode} mode)")


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
