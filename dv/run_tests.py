#!/usr/bin/env python3
"""Runs every self-checking test suite and sums up the results.

Each suite is a runner script that builds its bench with Verilator and runs
its cocotb tests; cocotb writes one JUnit results file per run. A failing test
is accepted only when the known-issues list of the README names it
(`suite::test`); any other failure, a suite that exits non-zero without a
recorded failure (build error, crash, time-out) or a suite that records no
test at all fails the run.
"""
import argparse
import pathlib
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parent.parent
PY = sys.executable

# name, command (run from the repository root), CI-mode arguments
SUITES = [
    ("common", ["dv/tests/common/run.py"], []),
    ("fma_lane", ["dv/tests/fma_lane/run.py"], []),
    ("vrf", ["dv/tests/vrf/run.py"], []),
    ("regs", ["dv/tests/regs/run.py"], []),
    ("cmd", ["dv/tests/cmd/run.py"], []),
    ("commit", ["dv/tests/commit/run.py"], []),
    ("top", ["dv/tests/top/run.py"], ["--quick"]),
]


def known_failures():
    """`suite::test` names listed in the README's known-issues section."""
    text = (ROOT / "README.md").read_text(encoding="utf-8")
    m = re.search(r"^## Known issues\n(.*?)(^## |\Z)", text, re.S | re.M)
    if not m:
        raise SystemExit("run_tests: README.md has no '## Known issues' section")
    return set(re.findall(r"`([\w.-]+::[\w.\[\]-]+)`", m.group(1)))


def results_since(start):
    """(classname.name, passed) of every JUnit test case written after start."""
    cases = []
    for xml in (ROOT / "build").rglob("*.xml"):
        if xml.stat().st_mtime < start:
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
    ap.add_argument("--full", action="store_true", help="no CI-mode arguments")
    args = ap.parse_args()
    known = known_failures()
    n_pass = n_fail = n_known = 0
    bad = []
    for name, cmd, ci_args in SUITES:
        if args.suite and name not in args.suite:
            continue
        script = ROOT / cmd[0]
        start = time.time() - 1
        print(f"=== suite {name}", flush=True)
        if not script.exists():
            print(f"run_tests: {name}: runner {cmd[0]} missing")
            bad.append(f"{name}: runner missing")
            continue
        full = [PY] + cmd + ([] if args.full else ci_args)
        rc = subprocess.call(full, cwd=ROOT)
        cases = results_since(start)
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
            bad.append(f"{name}: no test result recorded (rc={rc})")
        elif rc != 0 and not fails:
            bad.append(f"{name}: runner exited {rc} without a recorded failure")
        dt = time.time() - start
        print(f"=== suite {name}: {len(cases)} tests, {len(fails)} failed, rc={rc}, {dt:.0f} s")
    for b in bad:
        print(f"run_tests: FAIL {b}")
    print(f"known failures (README known issues): {n_known}")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
