#!/usr/bin/env python3
"""Runs every self-checking test suite and sums up the results.

Each suite is a runner script that builds its bench with Verilator and runs
its cocotb tests; cocotb writes one JUnit results file per simulation. All
suites start at once and share a pool of job slots sized from the machine's
cores (the cores this process may run on, or --jobs): a token pipe passed to every suite
(OGV_JOBSERVER), from which each simulation takes one slot while it runs and
each build one slot for its Verilator step and one per compile job for its
compile step (several slots are taken under the lock file
OGV_JOBSERVER_LOCK, one job at a time), so the long top-level suite takes
whatever slots the short suites leave free. The top-level suite starts its
longest simulations first (dv/tests/top/durations.tsv) and compiles its two
builds with more jobs when the pool has the slots, as they are the start of
the longest chain of work. Each suite writes its output to its own log file
(build/logs/<suite>.log) and has its own build folders; the summary at the
end gives per-suite counts and times.

A failing test is accepted only when the "Failing tests" list of the
README's known issues names it (`suite::test`) and the suite's runner ends with the verdict line
`RESULT: TEST-FAILURES N` (only test cases failed; tests/unit_runner.py).
Any other failure fails the run: a failed test not listed, a runner whose
last line is not its verdict or says BROKEN (a failed build, a crashed or
stopped simulator, a missing result file, an error of the runner itself),
a verdict that does not match the exit status, a suite that runs past its
time-out, and a suite that records no test at all. Only the
JUnit files written during the suite's run in the suite's own build folders
count. The last line is `N passed, N failed`.

  run_tests.py [--suite NAME ...] [--jobs N]   CI mode (make test)
  run_tests.py --full                          full runs (make test-long)
  run_tests.py --coverage [--jobs N]           the top suite's CI-mode tests on
                                               the coverage builds (make coverage)

The coverage mode runs only the top-level suite, with its CI-mode arguments
and --coverage (build/dv/cov0 and cov1; each simulation keeps its
coverage.dat and cover_points.json in its test folder); the same rules
decide its verdict. dv/coverage/report.py then merges and checks the
figures.
"""
import argparse
import glob
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parent.parent
PY = sys.executable
TOP_BUILD = os.environ.get("OGV_DV_BUILD", "build/dv")  # top/run.py honours it too
LOGS = ROOT / "build" / "logs"

# name, command (run from the repository root), CI-mode arguments, --full
# arguments, and the paths (glob patterns from the repository root) where
# the suite's runner writes its JUnit files. Only these are read for the
# suite, so a suite never counts another suite's results (build/common/regs
# lies beside the common cells' build/common/tests) nor a debug run's in a
# neighbouring folder (for example build/issue/dbg0). The order is the
# order of start: longest first.
SUITES = [
    ("top", ["dv/tests/top/run.py"], ["--quick"], ["--long"], [TOP_BUILD + "/cfg[01]"]),
    ("fma_lane", ["dv/tests/fma_lane/run.py"], [], ["--full"], ["build/lanetb/run"]),
    ("lsu", ["dv/tests/lsu/run.py"], [], [], ["build/lsu/cfg[01]"]),
    ("issue", ["dv/tests/issue/run.py"], [], [], ["build/issue/cfg[01]"]),
    ("divsqrt", ["dv/tests/divsqrt/run.py"], [], ["--full"],
     ["build/divsqrt/cfg0", "build/divsqrt/model"]),
    ("vrf", ["dv/tests/vrf/run.py"], [], [], ["build/vrf/cfg[01]"]),
    ("misc_cvt", ["dv/tests/misc_cvt/run.py"], [], ["--full"],
     ["build/misc_cvt/cfg0", "build/misc_cvt/model"]),
    ("common", ["dv/tests/common/run.py"], [], ["--full"], ["build/common/tests"]),
    ("regs", ["dv/tests/regs/run.py"], [], [], ["build/common/regs/cfg[01]"]),
    ("cmd", ["dv/tests/cmd/run.py"], [], [], ["build/cmd_tests/cfg[01]"]),
    ("commit", ["dv/tests/commit/run.py"], [], [], ["build/commit_tests/cfg[01]"]),
    ("commit_hb", ["dv/tests/commit/run_hb.py"], [], [], ["build/commit_hb/cfg[01]"]),
]


def cores():
    """Cores this process may run on (a CI container may have fewer than the
    machine)."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return os.cpu_count() or 2


def known_failures():
    """`suite::test` names listed in the README's known-issues section."""
    text = (ROOT / "README.md").read_text(encoding="utf-8")
    m = re.search(r"^## Known issues\n(.*?)(^## |\Z)", text, re.S | re.M)
    if not m:
        raise SystemExit("run_tests: README.md has no '## Known issues' section")
    # only the "Failing tests:" list counts; names mentioned in the other
    # lists of the section (missing features, weaknesses) are not accepted
    f = re.search(r"^Failing tests:\n(.*?)(^\S[^\n]*:\n|\Z)", m.group(1), re.S | re.M)
    if not f:
        raise SystemExit("run_tests: README.md known issues have no 'Failing tests:' list")
    return set(re.findall(r"`([\w.-]+::[\w.\[\]-]+)`", f.group(1)))


def results_since(start, patterns, secs=None):
    """(name, passed) of every JUnit test case written after start in the
    files or folders (searched recursively) that the patterns match; with
    secs (a list), each case's recorded time is appended to it."""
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
            if secs is not None:
                try:
                    secs.append(float(tc.get("time", "0")))
                except ValueError:
                    secs.append(0.0)
    return cases


class Run:
    """One suite in flight."""

    def __init__(self, suite, args, slots, fds, lock):
        self.name, cmd, ci_args, full_args, self.paths = suite
        self.slots = slots
        # the coverage mode's log does not replace the CI mode's
        self.log = LOGS / f"{self.name}{'_coverage' if args.coverage else ''}.log"
        self.start = time.time() - 1
        self.t0 = time.monotonic()
        self.timed_out = False
        full = [PY] + cmd + (full_args if args.full else ci_args) + ["--jobs", str(self.slots)]
        self.out = open(self.log, "w")
        self.out.write(" ".join(full[1:]) + "\n")
        self.out.flush()
        env = dict(os.environ, OGV_JOBSERVER=f"{fds[0]},{fds[1]}",
                   OGV_JOBSERVER_LOCK=str(lock))
        self.proc = subprocess.Popen(full, cwd=ROOT, start_new_session=True, stdout=self.out,
                                     stderr=subprocess.STDOUT, env=env, pass_fds=fds)

    def poll(self, timeout):
        rc = self.proc.poll()
        if rc is None and time.monotonic() - self.t0 > timeout:
            os.killpg(self.proc.pid, signal.SIGKILL)
            self.proc.wait()
            self.timed_out = True
            rc = -1
        if rc is not None:
            self.secs = time.monotonic() - self.t0
            self.out.close()
        return rc

    def kill(self):
        if self.proc.poll() is None:
            os.killpg(self.proc.pid, signal.SIGKILL)
            self.proc.wait()


def verdict_line(log):
    """The last non-empty line of a suite log (the runner's verdict)."""
    try:
        lines = [x for x in log.read_text(errors="replace").splitlines() if x.strip()]
    except OSError:
        return ""
    return lines[-1].strip() if lines else ""


def fail_lines(log):
    """The lines of a suite log that name a failure (for the summary)."""
    try:
        text = log.read_text(errors="replace").splitlines()
    except OSError:
        return []
    return [x for x in text if re.match(r"^(FAIL|ERROR|FAILED|RUN-ERROR)\b", x)][:20]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--suite", action="append", help="run only these suites")
    ap.add_argument("--full", action="store_true",
                    help="full runs: the suites' long arguments instead of the CI mode")
    ap.add_argument("--coverage", action="store_true",
                    help="the top suite's CI-mode tests on the coverage builds")
    ap.add_argument("--jobs", type=int, default=cores(),
                    help="job slots of the pool (default: the machine's cores)")
    ap.add_argument("--timeout", type=float, default=None,
                    help="seconds a suite may run before it is stopped and fails (default "
                    "3,600 in CI mode; 43,200 with --full: the full top suite runs 522 "
                    "simulations, about 20 slot-hours on the 8-core machine, and each "
                    "test's cycle watchdog still stops a hang)")
    args = ap.parse_args()
    if args.timeout is None:
        args.timeout = 43200.0 if args.full else 3600.0
    names = [n for n, *_ in SUITES]
    unknown = [n for n in args.suite or [] if n not in names]
    if unknown:
        print(f"run_tests: unknown suite(s) {' '.join(unknown)}; suites: {' '.join(names)}")
        return 1
    suites = SUITES
    if args.coverage:
        if args.full or args.suite:
            print("run_tests: --coverage runs the top suite's CI mode: no --full or --suite")
            return 1
        suites = [(n, cmd, ci + ["--coverage"], full, [TOP_BUILD + "/cov[01]"])
                  for n, cmd, ci, full, _ in SUITES if n == "top"]
        # coverage files of an earlier run would be merged with this one's
        for cfg in ("cov0", "cov1"):
            shutil.rmtree(ROOT / TOP_BUILD / cfg, ignore_errors=True)
    mode = "coverage" if args.coverage else "full" if args.full else "CI"
    known = known_failures()
    slots = max(1, args.jobs)
    LOGS.mkdir(parents=True, exist_ok=True)
    n_pass = n_fail = n_known = 0
    busy = 0.0  # seconds of test cases recorded (builds and start-up not included)
    bad = []
    times = []
    t_all = time.time()
    todo = [s for s in suites if not args.suite or s[0] in args.suite]
    for name, cmd, *_ in todo:
        if not (ROOT / cmd[0]).exists():
            print(f"run_tests: {name}: runner {cmd[0]} missing")
            bad.append(f"{name}: runner missing")
    todo = [s for s in todo if (ROOT / s[1][0]).exists()]
    print(f"run_tests: {len(todo)} suites, {slots} job slots "
          f"({mode} mode), logs in {LOGS.relative_to(ROOT)}/",
          flush=True)
    # the job slots: one byte per free slot
    fds = os.pipe()
    os.write(fds[1], b"+" * slots)
    # the lock under which a job takes several slots (a build's compile step)
    lock = LOGS / "jobserver.lock"
    lock.touch()
    running = []
    try:
        for suite in todo:
            r = Run(suite, args, slots, fds, lock)
            running.append(r)
            print(f"=== suite {r.name} started (log {r.log.relative_to(ROOT)})", flush=True)
        while running:
            time.sleep(1)
            for r in list(running):
                rc = r.poll(args.timeout)
                if rc is None:
                    continue
                running.remove(r)
                name = r.name
                if r.timed_out:
                    bad.append(f"{name}: stopped after the time-out of {args.timeout:.0f} s")
                case_secs = []
                cases = results_since(r.start, r.paths, case_secs)
                busy += sum(case_secs)
                fails = [c for c, ok in cases if not ok]
                n_pass += sum(1 for _, ok in cases if ok)
                for c in fails:
                    if f"{name}::{c}" in known:
                        n_known += 1
                        print(f"run_tests: {name}::{c} failed (known issue)")
                    else:
                        n_fail += 1
                        bad.append(f"{name}::{c}")
                last = verdict_line(r.log)
                if not cases:
                    bad.append(f"{name}: no test result recorded in {' '.join(r.paths)} "
                               f"(rc={rc})")
                if last.startswith("RESULT: BROKEN"):
                    bad.append(f"{name}: runner verdict {last!r} (build, simulator or runner "
                               f"error; RUN-ERROR lines in {r.log.relative_to(ROOT)})")
                elif not ((rc == 0 and last == "RESULT: PASS" and not fails)
                          or (rc == 1 and last.startswith("RESULT: TEST-FAILURES") and fails)):
                    bad.append(f"{name}: runner exited {rc} with last line {last[:80]!r} "
                               f"({len(fails)} failed tests recorded)")
                if rc != 0:
                    for line in fail_lines(r.log):
                        print(f"  {name}: {line}")
                times.append((name, len(cases), len(fails), rc, r.secs))
                print(f"=== suite {name}: {len(cases)} tests, {len(fails)} failed, rc={rc}, "
                      f"{r.secs:.0f} s", flush=True)
    finally:
        for r in running:
            r.kill()
    print(f"==== suites ({mode} mode, {slots} job slots)")
    for name, n, nf, rc, dt in times:
        print(f"{name:10} {n:4d} tests {nf:3d} failed  rc={rc:<3d} {dt:6.0f} s")
    wall = time.time() - t_all
    print(f"total {wall:.0f} s")
    # how full the job slots were: the recorded test time against the wall
    # time of every slot (the rest is builds, start-up and idle slots)
    print(f"slot use: {busy:.0f} s of test cases in {wall:.0f} s x {slots} slots "
          f"({100.0 * busy / max(1.0, wall * slots):.0f}%)")
    for b in bad:
        print(f"run_tests: FAIL {b}")
    print(f"known failures (README known issues): {n_known}")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
