#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv (make mutants).

  run_mutants.py [--ids m01,m02] [--jobs N] [--timeout S]

Each mutant is applied to a copy of the repository's files (git ls-files)
under build/mutants/<id>/: the line of the file whose text equals the
table's old text (the one nearest the recorded line number, as other changes
move lines) is replaced by the new text. The mutant's suite runner then runs
in the copy with the table's arguments. A mutant is killed when the runner
reports a failed test or a checker or simulator error (verdict
TEST-FAILURES or BROKEN without a failed build); it survives when the runner
passes. A copy whose old text is not found, a mutant that does not build, a
runner without a verdict line and a time-out are errors. Results go to
build/mutants/results.tsv and the summary; the exit status is 1 when a
mutant survives or an error occurs. A survivor whose table result starts
with "waived:" (the reason follows) counts as waived, not as a failure; the
table may hold at most MAX_WAIVED such rows (the sign-off section's limit).
A survivor whose result starts with "equivalent:" names the proof that the
mutant is equivalent (an eqy or SymbiYosys check run by make formal) and counts as
equivalent.
"""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
OUT = ROOT / "build" / "mutants"
MAX_WAIVED = 2
COLS = ["id", "kind", "file", "line", "old", "new", "suite", "args", "result"]
RUNNERS = {"top": "dv/tests/top/run.py", "fma_lane": "dv/tests/fma_lane/run.py",
           "divsqrt": "dv/tests/divsqrt/run.py", "misc_cvt": "dv/tests/misc_cvt/run.py",
           "common": "dv/tests/common/run.py", "cmd": "dv/tests/cmd/run.py",
           "commit": "dv/tests/commit/run.py", "commit_hb": "dv/tests/commit/run_hb.py",
           "lsu": "dv/tests/lsu/run.py",
           "regs": "dv/tests/regs/run.py", "vrf": "dv/tests/vrf/run.py",
           "issue": "dv/tests/issue/run.py"}


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if raw.startswith("#") or not raw.strip():
            continue
        f = raw.split("\t")
        if f[0] == "id":
            continue
        if len(f) != len(COLS):
            raise SystemExit(f"mutants.tsv: {f[0]}: {len(f)} columns, {len(COLS)} expected")
        rows.append(dict(zip(COLS, f)))
    return rows


def copy_repo(dst):
    if dst.exists():
        shutil.rmtree(dst)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split("\n")
    for rel in filter(None, files):
        src = ROOT / rel
        if src.is_file() and not rel.startswith("build/"):
            (dst / rel).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(src, dst / rel)


def apply(m, dst):
    """Replaces the old line in the copy; returns the line number used or an error."""
    path = dst / m["file"]
    if not path.is_file():
        return None, f"{m['file']} not found"
    lines = path.read_text().split("\n")
    hits = [i for i, x in enumerate(lines) if x.rstrip() == m["old"].rstrip()]
    if not hits:
        return None, "old text not found"
    if m["new"].rstrip() == m["old"].rstrip():
        return None, "new text equals old text"
    i = min(hits, key=lambda k: abs(k + 1 - int(m["line"])))
    lines[i] = m["new"]
    path.write_text("\n".join(lines))
    return i + 1, None


def marked(m, tag):
    """The text after tag ("waived:" or "equivalent:") of a row's result, up
    to the first ';' ('' when the result does not start with tag)."""
    r = m["result"]
    return r.split(";")[0][len(tag):].strip() if r.startswith(tag) else ""


def waiver(m):
    return marked(m, "waived:")


def run_one(m, timeout, jobs):
    dst = OUT / m["id"]
    copy_repo(dst)
    line, err = apply(m, dst)
    if err:
        return m["id"], "error", err
    cmd = [sys.executable, RUNNERS[m["suite"]]] + m["args"].split() + ["--jobs", str(jobs)]
    log = OUT / f"{m['id']}.log"
    env = dict(os.environ)
    env.pop("OGV_JOBSERVER", None)
    env.pop("OGV_DV_BUILD", None)
    try:
        r = subprocess.run(cmd, cwd=dst, capture_output=True, text=True, timeout=timeout,
                           env=env)
        text = r.stdout + r.stderr
    except subprocess.TimeoutExpired as exc:
        log.write_text(str(exc.stdout or ""))
        return m["id"], "error", f"time-out after {timeout} s"
    log.write_text(text)
    # the verdict is the last line of the runner's own output (stdout)
    lines = [x for x in r.stdout.splitlines() if x.strip()]
    last = lines[-1].strip() if lines else ""
    if "build failed" in text:
        return m["id"], "error", "the mutant does not build"
    if last == "RESULT: PASS" and r.returncode == 0:
        if waiver(m):
            return m["id"], "waived", f"{waiver(m)}; last run: line {line}: {m['suite']} passed"
        if marked(m, "equivalent:"):
            return (m["id"], "equivalent",
                    f"{marked(m, 'equivalent:')}; last run: line {line}: {m['suite']} passed")
        return m["id"], "survived", f"line {line}: {m['suite']} {m['args']} passed"
    if last.startswith(("RESULT: TEST-FAILURES", "RESULT: BROKEN")) or r.returncode != 0:
        # the failing tests and checker messages, without timings and log paths
        what = "; ".join(dict.fromkeys(re.sub(r" \(\d+ s, log .*$", "", x)[:120] for x in lines
                                       if re.match(r"^(FAIL|RUN-ERROR) ", x)))[:400]
        return m["id"], "killed", f"line {line}: {what or last}"
    return m["id"], "error", f"no verdict line (exit {r.returncode}, last line {last[:80]!r})"


def record():
    """Copies build/mutants/results.tsv into the result column of the table."""
    res = {}
    for raw in (OUT / "results.tsv").read_text().splitlines():
        f = raw.split("\t")
        if len(f) == 3:
            res[f[0]] = f"{f[1]}: {f[2]}" if f[1] != "killed" else f"killed ({f[2]})"
    out = []
    for raw in TABLE.read_text().splitlines():
        f = raw.split("\t")
        # a survivor of a waived or proved row keeps the row's reason
        keep = (f[-1].startswith(("waived:", "equivalent:"))
                and res.get(f[0], "").startswith("survived"))
        if not raw.startswith("#") and len(f) == len(COLS) and f[0] in res and not keep:
            f[-1] = res[f[0]].replace("\t", " ")
            raw = "\t".join(f)
        out.append(raw)
    TABLE.write_text("\n".join(out) + "\n")
    print(f"run_mutants: {len(res)} results written into {TABLE.relative_to(ROOT)}")
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--ids", default="", help="comma-separated mutant ids (default: all)")
    ap.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    ap.add_argument("--sim-jobs", type=int, default=2, help="--jobs of each suite runner")
    ap.add_argument("--timeout", type=int, default=2400, help="seconds per mutant")
    ap.add_argument("--record", action="store_true",
                    help="write the results of build/mutants/results.tsv into the table's "
                         "result column and stop (no run)")
    a = ap.parse_args()
    if a.record:
        return record()
    rows = read_table()
    nwaived = sum(1 for m in rows if waiver(m))
    if nwaived > MAX_WAIVED:
        print(f"run_mutants: {nwaived} waived mutants in the table, at most {MAX_WAIVED}")
        return 1
    want = [x for x in a.ids.split(",") if x]
    unknown = [x for x in want if x not in {m["id"] for m in rows}]
    if unknown:
        print(f"run_mutants: unknown id(s) {' '.join(unknown)}")
        return 1
    rows = [m for m in rows if not want or m["id"] in want]
    OUT.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, a.jobs)) as ex:
        res = list(ex.map(lambda m: run_one(m, a.timeout, a.sim_jobs), rows))
    # results of earlier runs of other ids are kept
    old = {}
    if (OUT / "results.tsv").exists():
        for raw in (OUT / "results.tsv").read_text().splitlines():
            f = raw.split("\t")
            if len(f) == 3:
                old[f[0]] = f
    for mid, verdict, note in res:
        old[mid] = [mid, verdict, note]
        print(f"{mid} {verdict}: {note}", flush=True)
    with open(OUT / "results.tsv", "w") as f:
        for mid in sorted(old):
            f.write("\t".join(old[mid]) + "\n")
    n = {v: sum(1 for _, x, _ in res if x == v)
         for v in ("killed", "survived", "equivalent", "waived", "error")}
    print(f"mutants: {n['killed']} killed, {n['survived']} survived, {n['equivalent']} "
          f"equivalent, {n['waived']} waived, {n['error']} errors of {len(res)} run")
    return 0 if n["survived"] == 0 and n["error"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
