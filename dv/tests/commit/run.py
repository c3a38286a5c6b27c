#!/usr/bin/env python3
"""Runner of the commit unit tests.

Builds the harness ogv_commit_tb with Verilator (assertions on, random initial
state) for each shipped configuration, runs every test module and exits
non-zero on any failure, including a build or simulation that does not run.

    python dv/tests/commit/run.py [--config 0|1] [--build DIR]
"""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

import unit_runner  # noqa: E402

BENCH = {
    "here": HERE,
    "toplevel": "ogv_commit_tb",
    "tests": ["test_commit_random", "test_commit_backpressure", "test_commit_traps"],
    "pkg": ["ogv_pkg.sv", "ogv_axis_if.sv", "ogv_alloc_if.sv", "ogv_cpl_if.sv",
            "ogv_buserr_if.sv", "ogv_ctl_if.sv", "ogv_fof_if.sv", "ogv_hb_if.sv", "ogv_fault_if.sv"],
    # the history buffer's common cells: first-entry finders, RAM wrapper
    # (macro models for the safety-monitor configuration), SECDED decoder
    "lists": ["dv/tests/commit/cells.f", "rtl/common/macro_models.f", "rtl/commit/commit.f",
              "rtl/commit/commit_chk.f"],
    # the commit bench reuses the record helpers of the front-end bench
    "pythonpath": [HERE, HERE.parent / "cmd"],
    "build": "commit_tests",
}

if __name__ == "__main__":
    sys.exit(unit_runner.main(BENCH, __doc__.splitlines()[0]))
