#!/usr/bin/env python3
"""Runs every self-checking test suite and sums up the results.

Each suite is a runner script that builds its bench with Verilator and runs
its cocotb tests; cocotb writes one JUnit results file per run. A failing test
is accepted only when the known-issues list of the README names it
(`suite::test`); any other failure, a suite that exits non-zero without a
recorded failure (build error, crash), a suite that runs past its time-out
or a suite that records no test at all fails the run. Only the JUnit files
written during the suite's run in the suite's own build folders count.

  run_tests.py [--suite NAME ...]   CI mode (make test)
  run_tests.py --full               full runs (make test-long)
"""
import argparse
import glob
import os
import pathlib
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parent.parent
PY = sys.executable
TOP_BUILD = os.environ.get("OGV_DV_BUILD", "build/dv")  # top/run.py honours it too

# name, command (run from the repository root), CI-mode arguments, --full
# arguments, and the paths (glob patterns from the repository root) where
# the suite's runner writes its JUnit files. Only these are read for the
# suite, so a suite never counts another suite's results (build/common/regs
# lies beside the common cells' build/common/tests) nor a debug run's in a
# neighbouring folder (for example build/issue/dbg0).
SUITES = [
    ("common", ["dv/tests/common/run.py"], [], ["--full"], ["build/common/tests"]),
    ("fma_lane", ["dv/tests/fma_lane/run.py"], [], [], ["build/lanetb/results.xml"]),
    ("vrf", ["dv/tests/vrf/run.py"], [], [], ["build/vrf/cfg[01]"]),
    ("regs", ["dv/tests/regs/run.py"], [], [], ["build/common/regs/cfg[01]"]),
    ("cmd", ["dv/tests/cmd/run.py"], [], [], ["build/cmd_tests/cfg[01]"]),
    ("commit", ["dv/tests/commit/run.py"], [], [], ["build/commit_tests/cfg[01]"]),
    ("issue", ["dv/tests/issue/run.py"], [], [], ["build/issue/cfg[01]"]),
    ("lsu", ["dv/tests/lsu/run.py"], [], [], ["build/lsu/cfg[01]"]),
    ("divsqrt", ["dv/tests/divsqrt/run.py"], [], ["--full"],
     ["build/divsqrt/cfg0", "build/divsqrt/model"]),
    ("misc_cvt", ["dv/tests/misc_cvt/run.py"], [], ["--full"],
     ["build/misc_cvt/cfg0", "build/misc_cvt/model"]),
    ("top", ["dv/tests/top/run.py"], ["--quick"], ["--long"], [TOP_BUILD + "/cfg[01]"]),
]


def known_failures():
    """`suite::test` names listed in the README's known-issues section."""
    text = (ROOT / "README.md").read_text(encoding="utf-8")
    m = re.search(r"^## Known issues\n(.*?)(^## |\Z)", text, re.S | re.M)
    if not m:
        raise SystemExit("run_tests: README.md has no '## Known issues' section")
    return set(re.findall(r"`([\w.-]+::[\w.\[\]-]+)`", m.group(1)))


def results_since(start, patterns):
    """(name, passed) of every JUnit test case written after start in the
    files or folders (searched recursively) that the patterns match."""
    xmls = set()
    for pattern in patterns:
        for path in map(pathlib.Path, glob.glob(str(ROOT / pattern))):
            if path.is_file() and path.suffix == ".xml":
                xmls.add(path.resolve())
            elif path.is_dir():
                xmls.update(x.resolve() for x in path.rglob("*.xml"))
    cases = []
    for xml in sorted(xmls):
        if not xml.is_file() or xml.stat().st_mtime < start:
            continue
        try:
            tree = ET.parse(xml)
        except ET.ParseError:
            continue
        for tc in tree.iter("testcase"):
            failed = tc.find("failure") is not None or tc.find("error") is not None
            cases.append((tc.get("name", "?"), not failed))
    return cases


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--suite", action="append", help="run only these suites")
    ap.add_argument("--full", action="store_true",
                    help="full runs: the suites' long arguments instead of the CI mode")
    ap.add_argument("--timeout", type=float, default=3600,
                    help="seconds a suite may run before it is stopped and fails")
    args = ap.parse_args()
    names = [n for n, *_ in SUITES]
    unknown = [n for n in args.suite or [] if n not in names]
    if unknown:
        print(f"run_tests: unknown suite(s) {' '.join(unknown)}; suites: {' '.join(names)}")
        return 1
    known = known_failures()
    n_pass = n_fail = n_known = 0
    bad = []
    times = []
    t_all = time.time()
    for name, cmd, ci_args, full_args, paths in SUITES:
        if args.suite and name not in args.suite:
            continue
        script = ROOT / cmd[0]
        start = time.time() - 1
        print(f"=== suite {name}", flush=True)
        if not script.exists():
            print(f"run_tests: {name}: runner {cmd[0]} missing")
            bad.append(f"{name}: runner missing")
            continue
        full = [PY] + cmd + (full_args if args.full else ci_args)
        proc = subprocess.Popen(full, cwd=ROOT, start_new_session=True)
        try:
            rc = proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            rc = -1
            bad.append(f"{name}: stopped after the time-out of {args.timeout:.0f} s")
        cases = results_since(start, paths)
        fails = [c for c, ok in cases if not ok]
        n_pass += sum(1 for _, ok in cases if ok)
        for c in fails:
            if f"{name}::{c}" in known:
                n_known += 1
                print(f"run_tests: {name}::{c} failed (known issue)")
            else:
                n_fail += 1
                bad.append(f"{name}::{c}")
        if not cases:
            bad.append(f"{name}: no test result recorded in {' '.join(paths)} (rc={rc})")
        elif rc != 0 and not fails:
            bad.append(f"{name}: runner exited {rc} without a recorded failure")
        dt = time.time() - start
        times.append((name, len(cases), len(fails), rc, dt))
        print(f"=== suite {name}: {len(cases)} tests, {len(fails)} failed, rc={rc}, {dt:.0f} s",
              flush=True)
    print(f"==== suites ({'full' if args.full else 'CI'} mode)")
    for name, n, nf, rc, dt in times:
        print(f"{name:10} {n:4d} tests {nf:3d} failed  rc={rc:<3d} {dt:6.0f} s")
    print(f"total {time.time() - t_all:.0f} s")
    for b in bad:
        print(f"run_tests: FAIL {b}")
    print(f"known failures (README known issues): {n_known}")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
