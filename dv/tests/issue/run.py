#!/usr/bin/env python3
"""Build and run the issue and FMA-pipe unit tests in both shipped
configurations (CONFIG 0 edge-inference, 1 safety-monitor), each test in a
simulation of its own. Arguments: test names and/or configuration numbers;
none runs everything; --jobs N simulations at once. Exits non-zero when a
build fails or any test fails."""

import pathlib
import sys

TEST_DIR = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(TEST_DIR.parent))
import unit_runner as ur  # noqa: E402

ROOT = ur.REPO
TOP = "ogv_issue_tb"
TESTS = {"test_issue_smoke": 20, "test_issue_random": 21, "test_issue_latency": 22,
         "test_issue_kernel": 23, "test_issue_fp16": 24, "test_issue_flush": 25,
         "test_issue_mix": 26, "test_issue_fwd": 27, "test_issue_reset": 28}
# the harness imports the reference model arithmetic from dv/model
ur.add_path(ROOT / "dv", TEST_DIR)


def sources():
    # the pipe's injection request type comes from the safety package
    pkg = ur.pkg_sources() + ["rtl/safety/ogv_safety_pkg.sv"]
    srcs, _ = ur.sources_of(pkg, ["rtl/common/common.f", "rtl/fma/lane.f",
                                  "rtl/issue/issue.f", "rtl/fma/pipe.f",
                                  "rtl/common/chk/chk.f", "rtl/issue/issue_chk.f"])
    return srcs + [TEST_DIR / "ogv_issue_tb.sv"]


def main():
    return ur.seeded_main(__doc__.splitlines()[0], "issue", TOP, TESTS, sources,
                          args=["-CFLAGS", "-O0"])


if __name__ == "__main__":
    sys.exit(main())
