"""Shared runner of the test benches: the file-list reader, the Verilator build
and the simulation loop used by every dv/tests/<suite>/run.py.

A bench's run.py describes its harness (sources, build arguments, parameters
per configuration) and its simulations (which test modules run together, with
which seed and environment) and calls the functions here:

- read_file_list() reads a Verilator file list: one entry per token, //
  and # comments, nested -f/-F lists, +incdir+ folders; relative paths are
  taken from the repository root, else from the list's folder.
- build() verilates and compiles one harness with assertions on and random
  initial state, into a build folder of its own.
- pkg_sources() names the shared package and its interfaces; seeded_main()
  is the command line of a bench with one simulation per test in both
  configurations; core_arg_parser() and run_core_bench() are the command line
  and the run of a configuration-free core bench (model self-test, one
  build, the bench's summary).
- run_sims() runs simulations of one build, up to `jobs` at a time, each in a
  test folder of its own with a result file of its own and its output in its
  own log file; a simulation that crashes, exits non-zero, writes no result
  file or records fewer tests than it ran fails, and so does an assertion
  message in its log.

Every runner ends its output with one verdict line (verdict()):
`RESULT: PASS`, `RESULT: TEST-FAILURES N` (exit 1: only test cases failed,
each recorded as failed in its result file) or `RESULT: BROKEN N` (exit 2: a
build failed, a simulator crashed or stopped, a result file is missing or
short, an assertion or simulator error is in a log, or a check of the runner
itself failed). run_tests.py accepts known test failures only under
`RESULT: TEST-FAILURES`.

The number of simulations run at once comes from --jobs (alone, a bench runs
two at a time). Under run_tests.py all suites run at once and share the
machine's job slots through a token pipe (OGV_JOBSERVER): each simulation
holds one token while it runs, each build one per compile job.
"""

import argparse
import copy
import fcntl
import heapq
import os
import pathlib
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor, as_completed
from dataclasses import dataclass, field

REPO = pathlib.Path(__file__).resolve().parents[2]
SEED = 1
# compile jobs of one build (a CI machine may have two cores only)
BUILD_JOBS = 2
# checks of every harness: assertions on, random initial state
BASE_ARGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"]
RAND_RESET = "+verilator+rand+reset+2"


def read_file_list(path, seen=None, root=REPO):
    """(sources, include folders) of a Verilator file list, nested lists followed;
    relative entries are taken from root (default: this repository)."""
    path = pathlib.Path(path).resolve()
    seen = seen if seen is not None else set()
    seen.add(path)
    sources, incdirs = [], []
    nested = False
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        for tok in line.split():
            if nested:
                nested = False
                sub = _resolve(tok, path.parent, root)
                if sub not in seen:
                    s, i = read_file_list(sub, seen, root)
                    sources += s
                    incdirs += i
            elif tok in ("-f", "-F"):
                nested = True
            elif tok.startswith("+incdir+"):
                incdirs += [_resolve(d, path.parent, root) for d in tok[8:].split("+") if d]
            elif tok.startswith(("-", "+")):
                raise SystemExit(f"{path}: option {tok} not understood by the file-list reader")
            else:
                sources.append(_resolve(tok, path.parent, root))
    if nested:
        raise SystemExit(f"{path}: -f without a file list")
    return sources, incdirs


def _resolve(name, base, root):
    p = pathlib.Path(os.path.expandvars(name))
    if p.is_absolute():
        return p
    for cand in (root / p, base / p):
        if cand.exists():
            return cand.resolve()
    raise SystemExit(f"file list entry {name} not found")


def sources_of(files=(), lists=()):
    """Sources and include folders of single files and file lists (repository
    paths), in order, each once."""
    srcs, incs = [], []
    for f in files:
        srcs.append((REPO / f).resolve())
    for rel in lists:
        s, i = read_file_list(REPO / rel)
        srcs += s
        incs += i
    return _unique(srcs), _unique(incs)


def pkg_sources():
    """The shared package and every interface of rtl/pkg (ogv_*_if.sv, in
    name order), as repository paths."""
    return ["rtl/pkg/ogv_pkg.sv"] + sorted(
        str(p.relative_to(REPO)) for p in (REPO / "rtl/pkg").glob("ogv_*_if.sv"))


def _unique(items):
    out = []
    for x in items:
        if x not in out:
            out.append(x)
    return out


def build(top, sources, build_dir, includes=(), parameters=None, args=(), always=True,
          jobs=BUILD_JOBS, slots=1):
    """Verilates and compiles one harness with `jobs` compile jobs (Verilator
    also splits the generated code into that many compile units); returns the
    cocotb runner. The builds of one runner process all use one value. Under
    run_tests.py the Verilator step holds one job slot and the compile step
    `slots` slots, each taken when the step starts and given back when it
    ends (a build never holds slots while it waits for more)."""
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    r = cocotb_runner.get_runner("verilator")
    run_cmds = r._execute_cmds

    def _execute_cmds(cmds, cwd, stdout=None):
        for cmd in cmds:
            with SLOT.take(slots if cmd and cmd[0] == "make" else 1):
                run_cmds([cmd], cwd, stdout)
    # the build's commands only: the simulations (copies of this runner)
    # run the runner's own method, under run_sim's slot
    r._execute_cmds = _execute_cmds
    try:
        r.build(sources=[str(s) for s in sources], includes=[str(i) for i in includes],
                hdl_toplevel=top, build_dir=str(build_dir),
                build_args=BASE_ARGS + ["-j", str(jobs)] + list(args),
                parameters=dict(parameters or {}), always=always)
    finally:
        del r._execute_cmds
    return r


class _JobServer:
    """Job slots shared by the suites of one run_tests.py run: a pipe holding
    one byte per free slot (OGV_JOBSERVER = "read fd,write fd"). Without it
    every job may start (the bench's own --jobs limits it). A simulation
    takes one slot (`with SLOT:`); a build's compile step takes one per
    compile job (`with SLOT.take(n):`). A job that takes several slots takes
    them under the lock file OGV_JOBSERVER_LOCK, so that only one job at a
    time holds some of its slots while it waits for the rest; every other
    job holds all of its slots and gives them back when it ends, so the
    waiting job always gets its slots (no two jobs wait on each other)."""

    def __init__(self, n=1):
        spec = os.environ.get("OGV_JOBSERVER", "")
        self.fds = tuple(int(x) for x in spec.split(",")) if spec else None
        self.lock = os.environ.get("OGV_JOBSERVER_LOCK", "")
        self.n = n

    def take(self, n):
        """A context that holds n slots."""
        return _JobServer(max(1, n))

    def _read_one(self):
        if not os.read(self.fds[0], 1):
            raise SystemExit("unit_runner: the job-slot pipe was closed")

    def __enter__(self):
        if not self.fds:
            return self
        if self.n == 1:
            self._read_one()
            return self
        if not self.lock:
            raise SystemExit("unit_runner: several job slots asked for without "
                             "OGV_JOBSERVER_LOCK")
        with open(self.lock, "a") as lk:
            fcntl.flock(lk, fcntl.LOCK_EX)
            try:
                for _ in range(self.n):
                    self._read_one()
            finally:
                fcntl.flock(lk, fcntl.LOCK_UN)
        return self

    def __exit__(self, *exc):
        if self.fds:
            os.write(self.fds[1], b"+" * self.n)
        return False


SLOT = _JobServer()


@dataclass
class Sim:
    """One simulation of a build: test modules run in one simulator process."""
    name: str                      # label in the summary
    modules: list                  # cocotb test modules
    test_dir: pathlib.Path         # its own folder: results.xml and sim.log
    seed: int = SEED               # Verilator's seed (+verilator+seed+)
    cocotb_seed: int = None        # COCOTB_RANDOM_SEED, where the bench fixes it
    env: dict = field(default_factory=dict)
    expect: int = None             # tests it must record (default: one per module)
    cost: float = 0.0              # expected seconds (run_builds starts the longest first)


def run_sim(runner, top, build_dir, sim):
    """Runs one simulation in a job slot; returns (list of (test, passed),
    notes, seconds)."""
    with SLOT:
        return _run_sim(runner, top, build_dir, sim)


def _run_sim(runner, top, build_dir, sim):
    sim.test_dir.mkdir(parents=True, exist_ok=True)
    xml = sim.test_dir / "results.xml"
    log = sim.test_dir / "sim.log"
    for f in (xml, log):
        if f.exists():
            f.unlink()
    notes = []
    t0 = time.monotonic()
    r = copy.deepcopy(runner)  # the runner keeps per-run state: one copy per run
    set_env = r._set_env_test

    def _set_env_test():
        # the runner lets the calling process's environment override extra_env:
        # the simulation's own settings (configuration, seed) come last
        set_env()
        r.env.update(sim.env)
    r._set_env_test = _set_env_test
    try:
        r.test(hdl_toplevel=top, test_module=sim.modules, build_dir=str(build_dir),
               test_dir=str(sim.test_dir), results_xml=str(xml), extra_env=sim.env,
               seed=sim.cocotb_seed, log_file=str(log),
               plusargs=[RAND_RESET, f"+verilator+seed+{sim.seed}"])
    except BaseException as exc:  # noqa: BLE001  a simulator that stops is a failure
        if isinstance(exc, KeyboardInterrupt):
            raise
        text = str(exc).splitlines()[0][:80] if str(exc) else ""
        notes.append(f"simulator stopped ({type(exc).__name__}: {text})")
    secs = time.monotonic() - t0
    cases = parse_results(xml)
    if cases is None:
        notes.append("no result file")
        cases = []
    expect = sim.expect if sim.expect is not None else len(sim.modules)
    if len(cases) != expect:
        notes.append(f"{len(cases)} tests recorded, {expect} expected")
    if "Assertion failed" in _read(log) or "%Error" in _read(log):
        notes.append("assertion or simulator error in the log")
    return cases, notes, secs


def parse_results(xml):
    """(test name, passed) of every test case of a JUnit file, None if unreadable."""
    try:
        root = ET.parse(xml).getroot()
    except (ET.ParseError, OSError):
        return None
    out = []
    for tc in root.iter("testcase"):
        bad = tc.find("failure") is not None or tc.find("error") is not None
        out.append((tc.get("name", "?"), not bad))
    return out


def _read(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return ""


def run_sims(runner, top, build_dir, sims, jobs, label=""):
    """Runs the simulations of one build, `jobs` at a time; prints one line per
    simulation and returns the failure messages."""
    fails = []
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as ex:
        futs = [(s, ex.submit(run_sim, runner, top, build_dir, s)) for s in sims]
        for s, fut in futs:
            fails += _report(label, s, *fut.result())
    return fails


# failures of this runner process: test cases that failed, and problems (a
# build, a simulator or a check of the runner that did not work)
_TEST_FAILURES = []
_PROBLEMS = []


def problem(msg):
    """Records a failure that is not a failed test case (it makes the verdict
    BROKEN)."""
    _PROBLEMS.append(msg)
    print(f"RUN-ERROR {msg}", flush=True)


def failed():
    """True when a test case or a problem has been recorded."""
    return bool(_TEST_FAILURES or _PROBLEMS)


def verdict():
    """Prints the runner's verdict line (the last line of its output) and
    returns its exit status: 0 pass, 1 failed test cases only, 2 broken."""
    if _PROBLEMS:
        print(f"RESULT: BROKEN {len(_PROBLEMS)}", flush=True)
        return 2
    if _TEST_FAILURES:
        print(f"RESULT: TEST-FAILURES {len(_TEST_FAILURES)}", flush=True)
        return 1
    print("RESULT: PASS", flush=True)
    return 0


def _rel(path):
    try:
        return path.relative_to(REPO)
    except ValueError:
        return path


def add_path(*dirs):
    """Puts folders on sys.path: the runner hands sys.path to the simulator's
    Python as PYTHONPATH (it overrides a PYTHONPATH given in the environment)."""
    for d in reversed(dirs):
        d = str(d)
        if d not in sys.path:
            sys.path.insert(0, d)


def arg_parser(description):
    ap = argparse.ArgumentParser(description=description)
    ap.add_argument("--jobs", type=int, default=int(os.environ.get("OGV_JOBS", "2")),
                    help="simulations run at once (default 2, or OGV_JOBS)")
    return ap


def finish(fails, name):
    """Prints the bench's failures and PASS or FAIL; returns 1 on a failure."""
    for f in fails:
        print(f"{name}: FAIL {f}")
    print(f"{name}: {'FAIL' if fails else 'PASS'}", flush=True)
    return 1 if fails else 0


@dataclass
class Build:
    """One harness build (one configuration) and the simulations run on it."""
    label: str
    top: str
    sources: list
    build_dir: pathlib.Path
    sims: list
    includes: list = field(default_factory=list)
    parameters: dict = field(default_factory=dict)
    args: list = field(default_factory=list)
    always: bool = True
    jobs: int = BUILD_JOBS         # compile jobs (and job slots under run_tests.py)


def run_builds(builds, jobs, name, final=True):
    """Builds side by side (up to jobs / Build.jobs at once) and runs each
    build's simulations as soon as it is built, `jobs` at a time in all.
    The simulations of every finished build wait in one queue, longest
    expected first (Sim.cost; equal costs in the order given), so that the
    last simulations to start are the short ones and no long one is left
    to run alone at the end. With final (a bench whose runner does nothing
    else) it prints the verdict line and returns the exit status; otherwise
    it returns 1 on a failure and the runner calls verdict() at its end."""
    fails = []
    # a build takes one job slot per compile job, never more than the pool
    bjobs = max([b.jobs for b in builds] or [BUILD_JOBS])
    nbuild = max(1, min(len(builds), jobs // bjobs))
    t0 = time.monotonic()

    def do_build(b):
        try:
            t = time.monotonic()
            r = build(b.top, b.sources, b.build_dir, b.includes, b.parameters, b.args,
                      b.always, b.jobs, min(b.jobs, max(1, jobs)))
        except BaseException as exc:  # noqa: BLE001  a build that fails is a failure
            if isinstance(exc, KeyboardInterrupt):
                raise
            print(f"FAIL {b.label}: build failed ({type(exc).__name__}: {exc})", flush=True)
            return None
        print(f"{b.label}: built in {time.monotonic() - t:.0f} s", flush=True)
        return r

    ready = _SimQueue(len(builds))

    def worker():
        while True:
            item = ready.get()
            if item is None:
                return
            b, r, s = item
            try:
                result = run_sim(r, b.top, b.build_dir, s)
            except BaseException as exc:  # noqa: BLE001  recorded, never lost
                result = ([], [f"runner error ({type(exc).__name__}: {exc})"], 0.0)
            ready.done(b, s, result)

    workers = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, jobs))]
    for w in workers:
        w.start()
    with ThreadPoolExecutor(max_workers=nbuild) as builders:
        bfuts = {builders.submit(do_build, b): b for b in builds}
        # each build's simulations join the queue as soon as it is built
        for f in as_completed(bfuts):
            b = bfuts[f]
            r = f.result()
            if r is None:
                fails.append(f"{b.label}: build failed")
                problem(f"{name} {b.label}: build failed")
                ready.add(b, None, [])
            else:
                ready.add(b, r, b.sims)
            for b2, s, (cases, notes, secs) in ready.results():
                fails += _report(f"{b2.label} ", s, cases, notes, secs)
    # every simulation's line as it finishes
    while any(w.is_alive() for w in workers):
        for b2, s, (cases, notes, secs) in ready.results(wait=1.0):
            fails += _report(f"{b2.label} ", s, cases, notes, secs)
    for w in workers:
        w.join()
    for b2, s, (cases, notes, secs) in ready.results():
        fails += _report(f"{b2.label} ", s, cases, notes, secs)
    print(f"{name}: {time.monotonic() - t0:.0f} s", flush=True)
    rc = finish(fails, name)
    return verdict() if final else rc


class _SimQueue:
    """The simulations of the finished builds, longest expected first, and
    the results of those that ran. get() returns None once every build has
    added its simulations and none is left."""

    def __init__(self, nbuilds):
        self._cv = threading.Condition()
        self._heap = []
        self._seq = 0
        self._open = nbuilds
        self._results = []

    def add(self, b, runner, sims):
        with self._cv:
            for s in sims:
                heapq.heappush(self._heap, (-s.cost, self._seq, b, runner, s))
                self._seq += 1
            self._open -= 1
            self._cv.notify_all()

    def get(self):
        with self._cv:
            while not self._heap and self._open > 0:
                self._cv.wait()
            if not self._heap:
                return None
            _, _, b, runner, s = heapq.heappop(self._heap)
            return b, runner, s

    def done(self, b, s, result):
        with self._cv:
            self._results.append((b, s, result))
            self._cv.notify_all()

    def results(self, wait=0.0):
        """The results recorded since the last call (waiting up to `wait`
        seconds for one when there is none)."""
        with self._cv:
            if wait and not self._results:
                self._cv.wait(wait)
            out, self._results = self._results, []
            return out


def _report(label, s, cases, notes, secs):
    bad = [n for n, ok in cases if not ok]
    ok = not bad and not notes
    what = f"{len(cases) - len(bad)}/{len(cases)} passed"
    if bad:
        what += ", failed: " + " ".join(bad)
    if notes:
        what += "; " + "; ".join(notes)
    print(f"{'PASS' if ok else 'FAIL'} {label}{s.name}: {what} ({secs:.0f} s, "
          f"log {_rel(s.test_dir / 'sim.log')})", flush=True)
    _TEST_FAILURES.extend(f"{label}{s.name}: {n}" for n in bad)
    for n in notes:
        problem(f"{label}{s.name}: {n}")
    return [] if ok else [f"{label}{s.name}: {what}"]


# ---------------------------------------------------------------------------
# Benches that build one harness per shipped configuration (cmd, commit)
# ---------------------------------------------------------------------------

def bench_build(bench, config, build_root):
    """The build of one configuration of a bench, all test modules in one
    simulation."""
    files = [pathlib.Path("rtl/pkg") / p for p in bench["pkg"]]
    files += [pathlib.Path("rtl/common/ogv_fifo.sv")]
    srcs, incs = sources_of(files, bench["lists"] + ["rtl/common/chk/chk.f"])
    srcs += [bench["here"] / f"{bench['toplevel']}.sv"]
    bdir = build_root / f"cfg{config}"
    sim = Sim("tests", list(bench["tests"]), bdir / "run", env={"OGV_CONFIG": str(config)})
    return Build(f"cfg{config}", bench["toplevel"], srcs, bdir, [sim], incs,
                 {"CONFIG": config})


def main(bench, description):
    """Command line of a bench: [--config 0|1] [--build DIR] [--jobs N]."""
    ap = arg_parser(description)
    ap.add_argument("--config", type=int, choices=(0, 1), action="append")
    ap.add_argument("--build", default=str(REPO / "build" / bench["build"]))
    args = ap.parse_args()
    add_path(*bench["pythonpath"])
    root = pathlib.Path(args.build).resolve()
    builds = [bench_build(bench, c, root) for c in args.config or [0, 1]]
    return run_builds(builds, args.jobs, bench["build"])


# ---------------------------------------------------------------------------
# Benches with one simulation per test in both configurations (issue, vrf)
# ---------------------------------------------------------------------------

def seeded_main(description, name, top, seeds, sources, args=()):
    """Command line of such a bench: test names and/or configuration numbers
    (none: every test in both configurations), --jobs N. Each configuration
    is built once (build/<name>/cfgN, parameter CONFIG, extra Verilator
    arguments args); test t runs alone on seed seeds[t] + 100 x CONFIG, for
    Verilator and cocotb, with OGV_CONFIG set. sources() gives the harness's
    sources."""
    ap = arg_parser(description)
    ap.add_argument("args", nargs="*", help="test names and/or configuration numbers")
    a = ap.parse_args()
    only = [x for x in a.args if not x.isdigit()]
    configs = [int(x) for x in a.args if x.isdigit()] or [0, 1]
    builds = []
    for config in configs:
        bdir = REPO / "build" / name / f"cfg{config}"
        sims = [Sim(test, [test], bdir / test, seed=seed0 + 100 * config,
                    cocotb_seed=seed0 + 100 * config, env={"OGV_CONFIG": str(config)})
                for test, seed0 in seeds.items() if not only or test in only]
        builds.append(Build(f"CONFIG={config}", top, sources(), bdir, sims,
                            parameters={"CONFIG": config}, args=list(args)))
    return run_builds(builds, a.jobs, name)


# ---------------------------------------------------------------------------
# Benches of one configuration-free core (divsqrt, misc_cvt)
# ---------------------------------------------------------------------------

def model_selftest(build, test_file):
    """Runs one test file of the reference model with pytest (JUnit results
    and log in <build>/model, from the repository that holds the file);
    prints pytest's last line and returns True when it passed."""
    out = build / "model"
    out.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={out / 'results.xml'}", str(test_file)]
    r = subprocess.run(cmd, cwd=test_file.parents[2], capture_output=True, text=True)
    (out / "pytest.log").write_text(r.stdout + r.stderr)
    print(r.stdout.strip().splitlines()[-1] if r.stdout.strip() else "pytest: no output")
    return r.returncode == 0


def core_arg_parser(description, build_name, count_opt, count_help):
    """Command line of a core bench: --full (long random run), the bench's
    random-count option, --build DIR, --root DIR (the tree that holds rtl/),
    --jobs N."""
    ap = arg_parser(description)
    ap.add_argument("--full", action="store_true", help="long random run")
    ap.add_argument(count_opt, type=int, help=count_help)
    ap.add_argument("--build", default=str(REPO / "build" / build_name))
    ap.add_argument("--root", default=str(REPO),
                    help="tree that holds rtl/ (default: this repository)")
    return ap


def run_core_bench(bench, args, env, summary_var, banner, summary):
    """A core bench's run: the self-test of the model's DIV and MISC parts,
    then one build of the core's wrapper (bench_build, CONFIG 0) with every
    test module in one simulation, then summary(<build>/summary), the folder
    where the tests write their counts (cleared first, named to the tests by
    the environment variable summary_var; env: the bench's other settings).
    Prints the verdict line and returns the exit status."""
    global REPO
    REPO = pathlib.Path(args.root).resolve()
    t0 = time.monotonic()
    build = pathlib.Path(args.build).resolve()
    fails = []
    print("== model self-test (DIV and MISC parts)")
    dv = pathlib.Path(__file__).resolve().parents[1]
    if not model_selftest(build, dv / "model" / "test_div_misc.py"):
        fails.append("model self-test failed")
        problem("model self-test failed (pytest, results in <build>/model)")
    summary_dir = build / "summary"
    for f in summary_dir.glob("*.json"):
        f.unlink()
    os.environ.update(env)
    os.environ[summary_var] = str(summary_dir)
    print(banner)
    add_path(*bench["pythonpath"])
    try:
        if run_builds([bench_build(bench, 0, build)], args.jobs, bench["build"], final=False):
            fails.append("bench failures (listed above)")
    except Exception as exc:  # a build that does not complete is a failure
        problem(f"build or run did not complete: {type(exc).__name__}: {exc}")
        fails.append("build or run did not complete")
    summary(summary_dir)
    print(f"time: {time.monotonic() - t0:.0f} s")
    if fails:
        print("FAIL: " + "; ".join(fails))
    return verdict()


if __name__ == "__main__":
    sys.exit("unit_runner: run a bench's run.py instead")
