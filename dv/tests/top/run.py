#!/usr/bin/env python3
"""Build ogv_top with Verilator (assertions on: the design's bound checkers of
rtl/ogv_chk.f and the AXI protocol checkers of dv/assert) for both shipped
configurations and run the top-level tests.

  run.py [--quick | --long] [--config 0|1] [--tests a,b] [--seed N]

--quick (default) runs the whole suite once per configuration on fixed seeds;
--long repeats the random tests on more seeds. Exits non-zero when any test
fails or cannot run."""

import argparse
import copy
import os
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
DV = HERE.parent.parent
ROOT = DV.parent
# the runner passes sys.path to the simulator's Python: the model and the
# environment packages live in dv/
sys.path.insert(0, str(DV))
# the CI machine has two cores: the C++ build runs two jobs
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

QUICK_SEEDS = {0: [11], 1: [12]}
# --long: 20 seeds per configuration (11, 21, ... 201 and 12, 22, ... 202)
LONG_SEEDS = {0: list(range(11, 211, 10)), 1: list(range(12, 212, 10))}
# tests repeated on every seed in --long; the others run once
RANDOM_TESTS = {"test_random_mix", "test_random_mix_notrap", "test_fma_fp32", "test_fma_fp64",
                "test_ldst_unit"}


def all_tests():
    return sorted(p.stem for p in HERE.glob("test_*.py"))


def read_filelist(path, seen=None):
    """Sources and include directories of a Verilator -f file list (paths relative
    to the repository root), followed recursively."""
    srcs, incs = [], []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("-f "):
            s, i = read_filelist(ROOT / line[3:].strip())
            srcs += s
            incs += i
        elif line.startswith("+incdir+"):
            incs.append(str(ROOT / line[len("+incdir+"):]))
        elif line.startswith("-") or line.startswith("+"):
            continue
        else:
            srcs.append(str(ROOT / line))
    return srcs, incs


# OGV_DV_BUILD moves the build folders (several people can build at once)
BUILD_ROOT = Path(os.environ.get("OGV_DV_BUILD", str(ROOT / "build" / "dv"))).resolve()


def build(config, standin=None, filelist=None, reuse=False):
    build_dir = BUILD_ROOT / f"cfg{config}"
    args = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
            "-j", "2", "--timescale", "1ns/1ps", "-Wno-lint", "-Wno-style"]
    if standin:
        srcs, incs = [str(ROOT / "rtl" / "pkg" / "ogv_pkg.sv"), str(standin)], []
        args += ["--timing"]
        build_dir = BUILD_ROOT / f"standin{config}"
    else:
        flist = Path(filelist) if filelist else ROOT / "rtl" / "ogv_top.f"
        if filelist:
            build_dir = BUILD_ROOT / f"alt{config}"
        if not flist.exists():
            raise SystemExit(f"cannot run: {flist} does not exist")
        srcs, incs = read_filelist(flist)
        if not filelist:  # the design's bound checkers need the RTL hierarchy
            chk_srcs, chk_incs = read_filelist(ROOT / "rtl" / "ogv_chk.f")
            srcs += chk_srcs
            incs += chk_incs
    srcs += [str(DV / "assert" / f) for f in
             ("ogv_assert_ctl.sv", "ogv_axis_chk.sv", "ogv_axi4_chk.sv", "ogv_axil_chk.sv",
              "top_bind.sv")]
    r = get_runner("verilator")
    r.build(sources=srcs, includes=incs, hdl_toplevel="ogv_top", build_dir=str(build_dir),
            build_args=args, parameters={"CONFIG": config}, always=not reuse)
    return r, build_dir


def model_selftest():
    """The reference model's self-test (dv/model/test_model.py, pytest): the
    model is checked against softfloatpy and ml-dtypes before it checks the
    design. Returns PASS or FAIL; JUnit results in <build>/model."""
    import subprocess
    out = BUILD_ROOT / "model"
    out.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={out / 'results.xml'}", str(DV / "model" / "test_model.py")]
    r = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (out / "pytest.log").write_text(r.stdout + r.stderr)
    return "PASS" if r.returncode == 0 else f"FAIL (pytest exit {r.returncode})"


def run_one(built, build_dir, config, test, seed, units, ls, extra):
    """One test in a simulator process of its own (a hang or crash stays local)."""
    test_dir = build_dir / f"s{seed}" / test
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"OGV_CONFIG": str(config), "OGV_SEED": str(seed), "OGV_UNITS": units,
           "OGV_LS_FUNCTS": ls}
    env.update(extra)
    r = copy.deepcopy(built)  # the runner keeps per-run state: one copy per run
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    note = ""
    t0 = time.monotonic()
    try:
        r.test(hdl_toplevel="ogv_top", test_module=test, build_dir=str(build_dir),
               test_dir=str(test_dir), extra_env=env,
               plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
               results_xml=str(xml), log_file=str(test_dir / "sim.log"))
    except Exception as e:  # the runner raises when a test fails or the simulator stops
        note = f" ({type(e).__name__}: {str(e).splitlines()[0][:60] if str(e) else ''})"
    secs = time.monotonic() - t0
    if "Assertion failed" in _read(test_dir / "sim.log"):
        return "FAIL (assertion)", secs
    res = parse_results(xml, [test])
    if note and all(v == "PASS" for v in res.values()):
        return "FAIL" + note, secs
    vals = list(res.values())
    if len(vals) != 1:
        return "FAIL (no single result)", secs
    return vals[0], secs


def _read(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return ""


def parse_results(xml, tests):
    res = {}
    try:
        root = ET.parse(xml).getroot()
    except (ET.ParseError, OSError, TypeError):
        return {t: "NOT RUN (no results)" for t in tests}
    for tc in root.iter("testcase"):
        name = tc.get("name")
        bad = tc.find("failure") is not None or tc.find("error") is not None
        res[name] = "FAIL" if bad else "PASS"
    return res


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--quick", action="store_true")
    ap.add_argument("--long", action="store_true")
    ap.add_argument("--config", type=int, choices=[0, 1], action="append")
    ap.add_argument("--tests", default="")
    ap.add_argument("--seed", type=int)
    ap.add_argument("--units", default=os.environ.get("OGV_UNITS", "FMA,LOAD,STORE"))
    ap.add_argument("--ls-functs", default=os.environ.get("OGV_LS_FUNCTS", "0"))
    ap.add_argument("--jobs", type=int, default=2, help="simulations run at once")
    ap.add_argument("--reuse-build", action="store_true",
                    help="keep an existing build when its sources did not change")
    ap.add_argument("--filelist", help="another file list than rtl/ogv_top.f")
    ap.add_argument("--standin", help="behavioural stand-in top (environment bring-up)")
    a = ap.parse_args()
    os.environ.setdefault("HOME", "/tmp")
    tests = [t for t in a.tests.split(",") if t] or all_tests()
    configs = a.config or [0, 1]
    summary = []
    sim_secs = {}
    if not a.tests and not a.standin:
        v = model_selftest()
        summary.append(("-", "-", "model self-test", v))
        print(f"model self-test: {v}", flush=True)
    for cfg in configs:
        t0 = time.monotonic()
        try:
            built, bdir = build(cfg, a.standin, a.filelist, a.reuse_build)
        except SystemExit as e:
            summary.append((cfg, "-", "build", f"FAIL ({e})"))
            continue
        except Exception as e:  # a build that fails is a failing check
            summary.append((cfg, "-", "build", f"FAIL ({type(e).__name__})"))
            continue
        print(f"CONFIG={cfg} build {time.monotonic() - t0:.0f} s", flush=True)
        t0 = time.monotonic()
        seeds = [a.seed] if a.seed is not None else (LONG_SEEDS if a.long else QUICK_SEEDS)[cfg]
        jobs = []
        for k, seed in enumerate(seeds):
            sel = tests if k == 0 else [t for t in tests if t in RANDOM_TESTS]
            extra = {"OGV_ITER": "2000"} if a.long else {}
            jobs += [(t, seed, extra) for t in sel]
        with ThreadPoolExecutor(max_workers=a.jobs) as ex:
            futs = [(t, seed, ex.submit(run_one, built, bdir, cfg, t, seed, a.units,
                                        a.ls_functs, x))
                    for t, seed, x in jobs]
            for t, seed, f in futs:
                v, secs = f.result()
                summary.append((cfg, seed, t, v))
                print(f"CONFIG={cfg} seed={seed} {t}: {v} ({secs:.0f} s)", flush=True)
        sim_secs[cfg] = time.monotonic() - t0
    print("\n==== top-level test summary ====")
    for cfg, seed, t, v in summary:
        print(f"CONFIG={cfg} seed={seed!s:<4} {t:<28} {v}")
    for cfg, secs in sim_secs.items():
        print(f"CONFIG={cfg} simulation wall time {secs:.0f} s ({a.jobs} jobs)")
    npass = sum(1 for *_, v in summary if v == "PASS")
    print(f"{npass}/{len(summary)} passed")
    return 0 if npass == len(summary) else 1


if __name__ == "__main__":
    sys.exit(main())
