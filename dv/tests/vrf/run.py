#!/usr/bin/env python3
"""Build and run the VRF and writeback testbench in both shipped
configurations (CONFIG 0 edge-inference, 1 safety-monitor with forced macros),
each test in a simulation of its own. Arguments: test names and/or
configuration numbers; none runs everything; --jobs N simulations at once.
Exits non-zero when a build fails or any test fails."""

import pathlib
import sys

TEST_DIR = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(TEST_DIR.parent))
import unit_runner as ur  # noqa: E402

ROOT = ur.REPO
TOP = "ogv_vrf_tb_top"
SEEDS = {"test_vrf_clear": 11, "test_vrf_random": 12, "test_vrf_tail": 13,
         "test_vrf_arb": 14, "test_vrf_ecc": 15}
ur.add_path(TEST_DIR)


def sources():
    pkg = ["rtl/pkg/ogv_pkg.sv"] + sorted(
        str(p.relative_to(ROOT)) for p in (ROOT / "rtl/pkg").glob("ogv_*_if.sv"))
    srcs, _ = ur.sources_of(pkg, ["rtl/common/common.f", "rtl/common/macro_models.f",
                                  "rtl/vrf/vrf.f", "rtl/wb/wb.f", "rtl/vrf/vrf_chk.f",
                                  "rtl/wb/wb_chk.f"])
    return srcs + [ROOT / "dv/assert/ogv_assert_ctl.sv", TEST_DIR / "ogv_vrf_tb_top.sv"]


def main():
    ap = ur.arg_parser(__doc__.splitlines()[0])
    ap.add_argument("args", nargs="*", help="test names and/or configuration numbers")
    a = ap.parse_args()
    only = [x for x in a.args if not x.isdigit()]
    configs = [int(x) for x in a.args if x.isdigit()] or [0, 1]
    builds = []
    for config in configs:
        bdir = ROOT / "build" / "vrf" / f"cfg{config}"
        sims = [ur.Sim(test, [test], bdir / test, seed=seed0 + 100 * config,
                       cocotb_seed=seed0 + 100 * config, env={"OGV_CONFIG": str(config)})
                for test, seed0 in SEEDS.items() if not only or test in only]
        builds.append(ur.Build(f"CONFIG={config}", TOP, sources(), bdir, sims,
                               parameters={"CONFIG": config}))
    return ur.run_builds(builds, a.jobs, "vrf")


if __name__ == "__main__":
    sys.exit(main())
