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
         "test_vrf_arb": 14, "test_vrf_ecc": 15, "test_vrf_ue_mark": 16,
         "test_vrf_ue_once": 17, "test_vrf_ue_count": 18, "test_vrf_ue_orphan": 19,
         "test_vrf_ue_restore_mark": 20, "test_vrf_ue_report_random": 21}
ur.add_path(TEST_DIR, ROOT / "dv")


def sources():
    srcs, _ = ur.sources_of(ur.pkg_sources(),
                            ["rtl/common/common.f", "rtl/common/macro_models.f", "rtl/vrf/vrf.f",
                             "rtl/wb/wb.f", "rtl/vrf/vrf_chk.f", "rtl/wb/wb_chk.f"])
    return srcs + [ROOT / "dv/assert/ogv_assert_ctl.sv", TEST_DIR / "ogv_vrf_tb_top.sv"]


def main():
    return ur.seeded_main(__doc__.splitlines()[0], "vrf", TOP, SEEDS, sources)


if __name__ == "__main__":
    sys.exit(main())
