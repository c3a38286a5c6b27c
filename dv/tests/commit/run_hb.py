#!/usr/bin/env python3
"""Runner of the commit unit's history-buffer tests.

Builds the harness ogv_commit_hb_tb with Verilator (assertions on, random
initial state) for each shipped configuration and runs the history-buffer
test modules; exits non-zero on any failure. The harness needs the history
buffer port of ogv_commit (ogv_hb_if, commit chapter); when the harness does
not build, every test of the configuration is recorded as failed in the
configuration's JUnit file (message: the build failure), so the failure is
counted per test and never read as a pass.

    python dv/tests/commit/run_hb.py [--config 0|1] [--build DIR]
"""

import argparse
import pathlib
import sys
from xml.sax.saxutils import escape

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

import unit_runner  # noqa: E402

TESTS = ["test_commit_hb_full", "test_commit_hb_restore", "test_commit_hb_flush",
         "test_commit_hb_free"]
BENCH = {
    "here": HERE,
    "toplevel": "ogv_commit_hb_tb",
    "tests": TESTS,
    "pkg": ["ogv_pkg.sv", "ogv_axis_if.sv", "ogv_alloc_if.sv", "ogv_cpl_if.sv",
            "ogv_buserr_if.sv", "ogv_ctl_if.sv", "ogv_hb_if.sv", "ogv_fault_if.sv"],
    # the history buffer keeps its words in the common RAM wrappers (macro
    # models) and decodes them with the common SECDED decoder
    "lists": ["rtl/common/common.f", "rtl/common/macro_models.f", "rtl/commit/commit.f",
              "rtl/commit/commit_chk.f", "rtl/common/chk/chk.f"],
    "pythonpath": [HERE, HERE.parent / "cmd", HERE.parent / "common"],
    "build": "commit_hb",
}


def run(config, build):
    """Builds and runs one configuration (as unit_runner.run, with the whole
    common-cell list); returns the failure messages."""
    import os

    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    repo = unit_runner.REPO
    sources = [repo / "rtl" / "pkg" / p for p in BENCH["pkg"]]
    for rel in BENCH["lists"]:
        sources += unit_runner.file_list(repo / rel)
    sources += [HERE / f"{BENCH['toplevel']}.sv"]
    sim = get_runner("verilator")
    bdir = build / f"cfg{config}"
    sim.build(sources=[str(s) for s in sources], hdl_toplevel=BENCH["toplevel"],
              build_dir=str(bdir),
              build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                          "unique", "-j", "2"],
              parameters={"CONFIG": config}, always=True)
    results = bdir / "results.xml"
    paths = [str(p) for p in BENCH["pythonpath"]] + [os.environ.get("PYTHONPATH", "")]
    env = {"OGV_CONFIG": str(config), "PYTHONPATH": os.pathsep.join(paths)}
    try:
        sim.test(hdl_toplevel=BENCH["toplevel"], test_module=BENCH["tests"],
                 build_dir=str(bdir), test_dir=str(bdir), results_xml=str(results),
                 extra_env=env,
                 plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{unit_runner.SEED}"])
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


def record_build_failure(bdir, config, reason):
    """JUnit file with every test failed by the build failure."""
    bdir.mkdir(parents=True, exist_ok=True)
    cases = "".join(
        f'<testcase classname="{t}" name="{t[len("test_"):]}"><failure message='
        f'"{escape(reason, {chr(34): "&quot;"})}"/></testcase>' for t in TESTS)
    (bdir / "results.xml").write_text(
        f'<testsuites><testsuite name="commit_hb_cfg{config}" tests="{len(TESTS)}" '
        f'failures="{len(TESTS)}">{cases}</testsuite></testsuites>\n')


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", type=int, choices=(0, 1), action="append")
    ap.add_argument("--build", default=str(unit_runner.REPO / "build" / BENCH["build"]))
    args = ap.parse_args()
    build = pathlib.Path(args.build).resolve()
    fails = []
    for config in args.config or [0, 1]:
        missing = [p for p in BENCH["pkg"] if not (unit_runner.REPO / "rtl" / "pkg" / p).exists()]
        if missing:
            reason = f"cannot build: {', '.join(missing)} not in rtl/pkg"
            record_build_failure(build / f"cfg{config}", config, reason)
            fails.append(f"config {config}: {reason}")
            continue
        try:
            fails += run(config, build)
        except (Exception, SystemExit) as exc:  # a harness that does not build: all fail
            reason = f"build failed ({type(exc).__name__})"
            record_build_failure(build / f"cfg{config}", config, reason)
            fails.append(f"config {config}: {reason}")
    if fails:
        print("FAIL: " + "; ".join(fails))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
