"""Shared runner of the unit benches that build one harness per shipped
configuration and run all their test modules in one simulation.

A bench's run.py names its harness, test modules, package files and design
file lists and calls main(); the build runs Verilator with assertions on and
random initial state, and the run exits non-zero on any failure, including a
build or simulation that does not run or a test module that records no
result.
"""

import argparse
import os
import pathlib
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
SEED = 1


def file_list(path):
    """Design files of a flat .f list (paths from the repository root)."""
    out = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            out.append(REPO / line)
    return out


def run(bench, config, build):
    """Builds and runs one configuration; returns the failure messages."""
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    sources = [REPO / "rtl" / "pkg" / p for p in bench["pkg"]]
    sources += [REPO / "rtl" / "common" / "ogv_fifo.sv"]
    for rel in bench["lists"]:
        sources += file_list(REPO / rel)
    # common-cell checkers (the FIFO checker binds to the queues)
    sources += file_list(REPO / "rtl" / "common" / "chk" / "chk.f")
    sources += [bench["here"] / f"{bench['toplevel']}.sv"]
    sim = get_runner("verilator")
    bdir = build / f"cfg{config}"
    sim.build(sources=[str(s) for s in sources], hdl_toplevel=bench["toplevel"],
              build_dir=str(bdir),
              build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                          "unique", "-j", "2"],
              parameters={"CONFIG": config}, always=True)
    results = bdir / "results.xml"
    paths = [str(p) for p in bench["pythonpath"]] + [os.environ.get("PYTHONPATH", "")]
    env = {"OGV_CONFIG": str(config), "PYTHONPATH": os.pathsep.join(paths)}
    try:
        sim.test(hdl_toplevel=bench["toplevel"], test_module=bench["tests"],
                 build_dir=str(bdir), test_dir=str(bdir), results_xml=str(results),
                 extra_env=env,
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
    if ntests != len(bench["tests"]):
        fails.append(f"config {config}: {ntests} tests ran, {len(bench['tests'])} expected")
    return fails


def main(bench, description):
    """Command line of a bench: [--config 0|1] [--build DIR]."""
    ap = argparse.ArgumentParser(description=description)
    ap.add_argument("--config", type=int, choices=(0, 1), action="append")
    ap.add_argument("--build", default=str(REPO / "build" / bench["build"]))
    args = ap.parse_args()
    fails = []
    for config in args.config or [0, 1]:
        fails += run(bench, config, pathlib.Path(args.build).resolve())
    if fails:
        print("FAIL: " + "; ".join(fails))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit("unit_runner: run a bench's run.py instead")
