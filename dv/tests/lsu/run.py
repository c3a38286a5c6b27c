"""Builds the load-store unit harness and runs its tests in both configurations,
each test in a simulation of its own, several at once.

Usage: python run.py [--tests a,b] [--jobs N] [config ...]   (default: all
tests, configs 0 1). Exits non-zero when a build fails, a test fails or a test
reports no result. LSU_SEED (default 1) and LSU_NRAND (random instructions,
default 120) vary the random tests.
"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import unit_runner as ur  # noqa: E402

ROOT = ur.REPO
# the bench's RAM is the top-level environment's AXI memory (dv/env)
ur.add_path(HERE, ROOT / "dv")


def sources():
    srcs, _ = ur.sources_of(ur.pkg_sources(),
                            ["rtl/common/common.f", "rtl/common/macro_models.f", "rtl/lsu/lsu.f",
                             "rtl/lsu/lsu_chk.f"])
    return srcs + [ROOT / "dv" / "assert" / "ogv_axi4_chk.sv",
                   ROOT / "dv" / "assert" / "ogv_assert_ctl.sv", HERE / "ogv_lsu_harness.sv"]


def all_tests():
    return sorted(p.stem for p in HERE.glob("test_*.py"))


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("--tests", default="", help="comma-separated test names (default: all)")
    ap.add_argument("configs", nargs="*", type=int, default=[0, 1])
    a = ap.parse_args()
    tests = [t for t in a.tests.split(",") if t] or all_tests()
    unknown = [t for t in tests if t not in all_tests()]
    if unknown:
        print(f"unknown test(s): {' '.join(unknown)}")
        return 1
    seed = int(os.environ.get("LSU_SEED", "1"))
    builds = []
    for c in a.configs:
        bdir = ROOT / "build" / "lsu" / f"cfg{c}"
        env = {"LSU_CONFIG": str(c), "LSU_SEED": str(seed),
               "LSU_NRAND": os.environ.get("LSU_NRAND", "120")}
        sims = [ur.Sim(t, [t], bdir / t, seed=seed, env=env) for t in tests]
        builds.append(ur.Build(f"cfg{c}", "ogv_lsu_harness", sources(), bdir, sims,
                               parameters={"CONFIG": c}, args=["--timing"]))
    return ur.run_builds(builds, a.jobs, "lsu")


if __name__ == "__main__":
    sys.exit(main())
