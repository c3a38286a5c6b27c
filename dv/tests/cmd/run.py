#!/usr/bin/env python3
"""Runner of the command front-end unit tests.

Builds the harness ogv_cmd_tb with Verilator (assertions on, random initial
state) for each shipped configuration, runs every test module and exits
non-zero on any failure, including a build or simulation that does not run.

    python dv/tests/cmd/run.py [--config 0|1] [--build DIR]
"""

import argparse
import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
REPO = HERE.parents[2]

TOPLEVEL = "ogv_cmd_tb"
TESTS = ["test_cmd_random", "test_cmd_legality", "test_cmd_setvl", "test_cmd_flush",
         "test_cmd_watchdog", "test_cmd_throughput"]
PKG = ["ogv_pkg.sv", "ogv_axis_if.sv", "ogv_uop_if.sv", "ogv_ctl_if.sv", "ogv_regs_if.sv",
       "ogv_fault_if.sv"]
SEED = 1


def file_list(path):
    out = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            out.append(REPO / line)
    return out


def run(config, build):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    sources = [REPO / "rtl" / "pkg" / p for p in PKG]
    sources += [REPO / "rtl" / "common" / "ogv_fifo.sv"]
    sources += file_list(REPO / "rtl" / "cmd" / "cmd.f")
    sources += file_list(REPO / "rtl" / "cmd" / "cmd_chk.f")
    # common-cell checkers (the FIFO checker binds to the queues)
    sources += file_list(REPO / "rtl" / "common" / "chk" / "chk.f")
    sources += [HERE / "ogv_cmd_tb.sv"]
    sim = get_runner("verilator")
    bdir = build / f"cfg{config}"
    sim.build(sources=[str(s) for s in sources], hdl_toplevel=TOPLEVEL, build_dir=str(bdir),
              build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                          "unique", "-j", "2"],
              parameters={"CONFIG": config}, always=True)
    results = bdir / "results.xml"
    env = {"OGV_CONFIG": str(config),
           "PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])}
    try:
        sim.test(hdl_toplevel=TOPLEVEL, test_module=TESTS, build_dir=str(bdir),
                 test_dir=str(bdir), results_xml=str(results), extra_env=env,
                 plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"])
    except SystemExit as exc:
        return [f"config {config}: simulator exited with status {exc.code}"]
    try:
        ntests, nfail = get_results(results)
    except RuntimeError as exc:
        return [f"config {config}: {exc}"]
    fails = []
    if nfail:
        fails.append(f"config {config}: {nfail} of {ntests} tests failed")
    if ntests != len(TESTS):
        fails.append(f"config {config}: {ntests} tests ran, {len(TESTS)} expected")
    return fails


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", type=int, choices=(0, 1), action="append")
    ap.add_argument("--build", default=str(REPO / "build" / "cmd_tests"))
    args = ap.parse_args()
    fails = []
    for config in args.config or [0, 1]:
        fails += run(config, pathlib.Path(args.build).resolve())
    if fails:
        print("FAIL: " + "; ".join(fails))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
