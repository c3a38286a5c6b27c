#!/usr/bin/env python3
"""Merges the coverage of the top-level coverage runs and checks it.

  report.py [--build build/dv] [--out build/coverage]

Reads every coverage.dat and cover_points.json under <build>/cov0 and cov1
(written by `dv/run_tests.py --coverage`), merges the .dat files with
verilator_coverage (merged.dat, and merged.info in lcov form), and writes to
<out>:
- summary.txt: line and branch coverage of rtl/ per unit (folder) and in
  all, after the exclusions of dv/coverage/exclusions.txt, and every cover
  point with its bins;
- uncovered.txt: every line and branch of rtl/ not hit, per file.
The check fails (exit 1) when the RTL's line or branch coverage is under the
requirements' 90%, when a cover point has a bin never hit (SystemVerilog
cover properties of the bound checkers, counted points of the scoreboard,
and points the scoreboard cannot observe), when no coverage file is found,
when verilator_coverage fails, or when an exclusion has no reason or matches
nothing. The last line is `coverage: PASS` or `coverage: FAIL (reasons)`.
"""

import argparse
import fnmatch
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
from collections import defaultdict

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import unit_runner as ur  # noqa: E402

TARGET = 90.0  # the requirements' figure for lines and branches
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
CONFIGS = ("cov0", "cov1")


def read_exclusions():
    """[(relative path, first line, last line, entry line)]: a whole file has
    None for the lines; the entry line is the line of exclusions.txt."""
    out, bad = [], []
    for n, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        what, sep, reason = line.partition(" -- ")
        kind, _, arg = what.strip().partition(" ")
        if not sep or not reason.strip():
            bad.append(f"exclusions.txt:{n}: no reason")
            continue
        if kind == "list":
            srcs, _ = ur.read_file_list(ROOT / arg.strip())
            for s in srcs:
                out.append((str(pathlib.Path(s).resolve().relative_to(ROOT)), None, None, n))
        elif kind == "function":
            path, _, name = arg.strip().partition(":")
            rng = function_lines(ROOT / path, name.strip())
            if rng is None:
                bad.append(f"exclusions.txt:{n}: no function {name.strip()!r} in {path}")
                continue
            out.append((path, rng[0], rng[1], n))
        elif kind == "file":
            path, _, rng = arg.strip().partition(":")
            lo = hi = None
            if rng:
                a, _, b = rng.partition("-")
                lo, hi = int(a), int(b or a)
            out.append((path, lo, hi, n))
        else:
            bad.append(f"exclusions.txt:{n}: unknown kind {kind!r}")
    return out, bad


def function_lines(path, name):
    """(first, last) line of the one SystemVerilog function called name in the
    file (its `function` line to its `endfunction` line), or None when the file
    has no such function or more than one."""
    if not path.is_file():
        return None
    lines = path.read_text().splitlines()
    head = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    found = [k for k, t in enumerate(lines, 1) if head.search(t)]
    if len(found) != 1:
        return None
    for k in range(found[0], len(lines) + 1):
        if re.match(r"^\s*endfunction\b", lines[k - 1]):
            return found[0], k
    return None


def excluded(excl, rel, line, used):
    """True when an exclusion covers the line; records the entry in used."""
    for path, lo, hi, n in excl:
        if fnmatch.fnmatch(rel, path) and (lo is None or lo <= line <= hi):
            used.add(n)
            return True
    return False


def parse_info(info):
    """{file: {line: count}} from the lcov file (a line counts once, hit when
    any block on it was entered in any instance)."""
    files = {}
    cur = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            cur = str(pathlib.Path(raw[3:]).resolve())
            files.setdefault(cur, defaultdict(int))
        elif raw.startswith("DA:") and cur:
            ln, cnt = raw[3:].split(",")[:2]
            files[cur][int(ln)] += int(cnt)
    return files


def dat_points(dat):
    """[(key-value dict, count)] of a coverage .dat file."""
    out = []
    for raw in dat.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, cnt = raw[3:].rpartition("' ")
        kv = dict(x.split("\x02", 1) for x in body.split("\x01") if "\x02" in x)
        out.append((kv, int(cnt)))
    return out


def branch_points(merged):
    """{file: {(line, ordinal, arm): count}} of the branch points (if, else,
    case arms): one point per source branch, summed over every instance and
    parameter set (as a line is)."""
    files = defaultdict(lambda: defaultdict(int))
    for kv, cnt in dat_points(merged):
        if kv.get("t") != "branch":
            continue
        f = str(pathlib.Path(kv.get("f", "?")).resolve())
        files[f][(int(kv.get("l", 0)), int(kv.get("n", 0)), kv.get("o", "?"))] += cnt
    return files


def user_points(merged):
    """{(file, hierarchy, name): count} of the cover properties (v_user)."""
    pts = defaultdict(int)
    for kv, cnt in dat_points(merged):
        if kv.get("t") == "user" or kv.get("page", "").startswith("v_user"):
            pts[(pathlib.Path(kv.get("f", "?")).name, kv.get("h", "?"), kv.get("o", "?"))] += cnt
    return pts


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build", default=str(ROOT / os.environ.get("OGV_DV_BUILD", "build/dv")))
    ap.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    a = ap.parse_args()
    build, out = pathlib.Path(a.build), pathlib.Path(a.out)
    out.mkdir(parents=True, exist_ok=True)
    fails = []
    dats = sorted(p for c in CONFIGS for p in (build / c).glob("s*/*/coverage.dat"))
    jsons = sorted(p for c in CONFIGS for p in (build / c).glob("s*/*/cover_points.json"))
    for c in CONFIGS:
        if not list((build / c).glob("s*/*/coverage.dat")):
            fails.append(f"no coverage.dat under {build / c}")
    if not shutil.which("verilator_coverage"):
        fails.append("verilator_coverage not found")
    if not dats or fails:
        print("coverage: FAIL (" + "; ".join(fails or ["no coverage.dat"]) + ")")
        return 1
    merged, info = out / "merged.dat", out / "merged.info"
    for cmd in (["verilator_coverage", "--write", str(merged)] + [str(d) for d in dats],
                ["verilator_coverage", "--write-info", str(info), str(merged)]):
        r = subprocess.run(cmd, capture_output=True, text=True)
        if r.returncode != 0 or not pathlib.Path(cmd[2]).exists():
            print(f"coverage: FAIL (verilator_coverage exit {r.returncode}: "
                  f"{(r.stderr or r.stdout).strip()[:200]})")
            return 1
    excl, bad = read_exclusions()
    fails += bad
    files = parse_info(info)
    branches = branch_points(merged)
    rtl = ROOT / "rtl"
    units = defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, branches hit, branches
    used_excl = set()  # entries of exclusions.txt that excluded something
    excl_files = set()
    unc = []
    for f in sorted(set(files) | set(branches)):
        lines, brs = files.get(f, {}), branches.get(f, {})
        p = pathlib.Path(f)
        if rtl not in p.parents:
            continue
        rel = str(p.relative_to(ROOT))
        unit = p.relative_to(rtl).parts[0] if len(p.relative_to(rtl).parts) > 1 else "top"
        miss_l, miss_b = [], []
        for ln, cnt in sorted(lines.items()):
            if excluded(excl, rel, ln, used_excl):
                excl_files.add(rel)
                continue
            units[unit][1] += 1
            units[unit][0] += cnt > 0
            if not cnt:
                miss_l.append(ln)
        for (ln, _, br), cnt in sorted(brs.items()):
            if excluded(excl, rel, ln, used_excl):
                continue
            units[unit][3] += 1
            units[unit][2] += cnt > 0
            if not cnt:
                miss_b.append(f"{ln}:{br}")
        if miss_l or miss_b:
            unc.append(f"{rel}\n  lines: {' '.join(map(str, miss_l))}\n"
                       f"  branches: {' '.join(miss_b)}")
    for n in sorted({e[3] for e in excl} - used_excl):
        fails.append(f"exclusions.txt:{n}: the entry excludes nothing that was measured")
    tot = [sum(u[i] for u in units.values()) for i in range(4)]
    rep = [f"Coverage of rtl/ (lines and branch arms, verilator_coverage), {len(dats)} simulations "
           f"of the top-level CI-mode tests in both configurations, merged",
           f"exclusions: dv/coverage/exclusions.txt ({len(excl_files)} files excluded)", "",
           f"{'unit':14} {'lines':>16} {'line %':>7} {'branches':>16} {'branch %':>8}"]
    low = []
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        rep.append(f"{unit:14} {lh:7d} / {lt:6d} {pct(lh, lt):6.1f}% {bh:7d} / {bt:6d} "
                   f"{pct(bh, bt):7.1f}%")
        if pct(lh, lt) < TARGET or pct(bh, bt) < TARGET:
            low.append(unit)
    rep.append(f"{'all of rtl/':14} {tot[0]:7d} / {tot[1]:6d} {pct(tot[0], tot[1]):6.1f}% "
               f"{tot[2]:7d} / {tot[3]:6d} {pct(tot[2], tot[3]):7.1f}%")
    rep.append(f"units under {TARGET:.0f}% (line or branch): {' '.join(low) or 'none'}")
    if pct(tot[0], tot[1]) < TARGET:
        fails.append(f"line coverage {pct(tot[0], tot[1]):.1f}% under {TARGET:.0f}%")
    if pct(tot[2], tot[3]) < TARGET:
        fails.append(f"branch coverage {pct(tot[2], tot[3]):.1f}% under {TARGET:.0f}%")
    # cover properties of the bound checkers
    rep += ["", "Cover properties (SystemVerilog, per instance):"]
    for (f, h, name), cnt in sorted(user_points(merged).items()):
        rep.append(f"  {'HIT ' if cnt else 'MISS'} {h} ({f}): {cnt}")
        if not cnt:
            fails.append(f"cover property {h} never hit")
    # counted cover points of the scoreboard
    counts = defaultdict(lambda: defaultdict(int))
    unmeasured = {}
    for j in jsons:
        d = json.loads(j.read_text())
        for pnt, bins in d["points"].items():
            for b, c in bins.items():
                counts[pnt][b] += c
        unmeasured.update(d.get("unmeasured", {}))
    if not jsons:
        fails.append("no cover_points.json found")
    rep += ["", f"Cover points of the test plan (scoreboard, {len(jsons)} simulations):"]
    for pnt in sorted(counts):
        bins = counts[pnt]
        missed = [b for b, c in bins.items() if not c]
        rep.append(f"  {'HIT ' if not missed else 'MISS'} {pnt}: {len(bins) - len(missed)} of "
                   f"{len(bins)} bins hit")
        if missed:
            rep.append("       never hit: " + " ".join(sorted(missed)))
            fails.append(f"cover point {pnt}: {len(missed)} of {len(bins)} bins never hit")
    for pnt, why in sorted(unmeasured.items()):
        rep.append(f"  MISS {pnt}: not measured ({why})")
        fails.append(f"cover point {pnt} not measured")
    (out / "summary.txt").write_text("\n".join(rep) + "\n")
    (out / "uncovered.txt").write_text("\n".join(unc) + "\n")
    print("\n".join(rep))
    print(f"coverage: details in {out.relative_to(ROOT) if ROOT in out.parents else out}/"
          f"summary.txt and uncovered.txt")
    for f in fails:
        print(f"coverage: FAIL {f}")
    print("coverage: PASS" if not fails else f"coverage: FAIL ({len(fails)} checks)")
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
