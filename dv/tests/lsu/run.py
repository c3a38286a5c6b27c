"""Builds the load-store unit harness and runs its tests in both configurations.

Usage: python run.py [config ...]   (default: 0 1). Exits non-zero on failure.
LSU_SEED (default 1) and LSU_NRAND (random instructions, default 120) vary
the random test.
"""

import os
import sys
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
    srcs += [HERE / "ogv_lsu_harness.sv"]
    return srcs


def run(config, seed=None):
    if seed is None:
        seed = int(os.environ.get("LSU_SEED", "1"))
    build = ROOT / "build" / "lsu" / f"cfg{config}"
    r = get_runner("verilator")
    r.build(sources=sources(), hdl_toplevel="ogv_lsu_harness", build_dir=build,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                        "-j", "2", "--timing"],
            parameters={"CONFIG": config}, always=True)
    os.environ["LSU_CONFIG"] = str(config)
    os.environ["LSU_SEED"] = str(seed)
    res = r.test(hdl_toplevel="ogv_lsu_harness", test_module="test_lsu", build_dir=build,
                 test_dir=HERE, plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                 extra_env={"LSU_CONFIG": str(config), "LSU_SEED": str(seed),
                            "LSU_NRAND": os.environ.get("LSU_NRAND", "120")})
    return res


def main():
    configs = [int(a) for a in sys.argv[1:]] or [0, 1]
    failed = 0
    for c in configs:
        xml = run(c)
        text = Path(xml).read_text()
        failed += text.count("<failure")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
