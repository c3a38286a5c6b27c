"""Builds the load-store unit harness and runs its tests in both configurations.

Usage: python run.py [--tests a,b] [config ...]   (default: all tests, configs 0 1).
Exits non-zero when a build fails, a test fails or a test reports no result.
LSU_SEED (default 1) and LSU_NRAND (random instructions, default 120) vary
the random tests.
"""

import argparse
import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent


def flist(path):
    out = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            out.append(ROOT / line)
    return out


def sources():
    pkg = ROOT / "rtl" / "pkg"
    srcs = [pkg / "ogv_pkg.sv"] + sorted(pkg.glob("ogv_*_if.sv"))
    srcs += flist("rtl/common/common.f") + flist("rtl/common/macro_models.f")
    srcs += flist("rtl/lsu/lsu.f") + flist("rtl/lsu/lsu_chk.f")
    srcs += [ROOT / "dv" / "assert" / "ogv_axi4_chk.sv", HERE / "ogv_lsu_harness.sv"]
    return srcs


def all_tests():
    return sorted(p.stem for p in HERE.glob("test_*.py"))


def run(config, tests, seed):
    build = ROOT / "build" / "lsu" / f"cfg{config}"
    r = get_runner("verilator")
    r.build(sources=sources(), hdl_toplevel="ogv_lsu_harness", build_dir=build,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                        "-j", "2", "--timing"],
            parameters={"CONFIG": config}, always=True)
    xml = build / "results.xml"
    if xml.exists():
        xml.unlink()
    env = {"LSU_CONFIG": str(config), "LSU_SEED": str(seed),
           "LSU_NRAND": os.environ.get("LSU_NRAND", "120")}
    r.test(hdl_toplevel="ogv_lsu_harness", test_module=tests, build_dir=build, test_dir=HERE,
           results_xml=str(xml), plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
           extra_env=env)
    return xml


def failures(xml, tests):
    """Failed or missing tests of one run (a test without a result fails)."""
    if not xml.exists():
        return [f"{t} (no result)" for t in tests]
    seen, bad = set(), []
    for case in ET.parse(xml).getroot().iter("testcase"):
        seen.add(case.get("name"))
        if case.find("failure") is not None or case.find("error") is not None:
            bad.append(case.get("name"))
    bad += [f"{t} (no result)" for t in tests if t not in seen]
    return bad


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--tests", default="", help="comma-separated test names (default: all)")
    ap.add_argument("configs", nargs="*", type=int, default=[0, 1])
    a = ap.parse_args()
    tests = [t for t in a.tests.split(",") if t] or all_tests()
    seed = int(os.environ.get("LSU_SEED", "1"))
    bad = []
    for c in a.configs:
        bad += [f"cfg{c}: {t}" for t in failures(run(c, tests, seed), tests)]
    for b in bad:
        print(f"FAILED {b}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
