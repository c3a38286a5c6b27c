#!/usr/bin/env python3
"""Runner of the commit unit's history-buffer tests.

Builds the commit unit's harness ogv_commit_tb (the one the commit suite
uses; it brings out the history-buffer port, the restore ECC report and the
watchdog input) with Verilator (assertions on, random initial state) for each
shipped configuration, in a build folder of its own, runs the history-buffer
test modules and ends with the shared runner's verdict line (non-zero exit on any
failure, including a build or simulation that does not run).

    python dv/tests/commit/run_hb.py [--config 0|1] [--build DIR] [--jobs N]
"""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

import unit_runner  # noqa: E402

BENCH = {
    "here": HERE,
    "toplevel": "ogv_commit_tb",
    "tests": ["test_commit_hb_full", "test_commit_hb_restore", "test_commit_hb_flush",
              "test_commit_hb_free", "test_commit_hb_odd", "test_commit_wdog_report",
              "test_commit_hb_mcheck", "test_commit_hb_rep", "test_commit_hb_rep_we0",
              "test_commit_hb_rep_we1", "test_commit_hb_rep_order", "test_commit_hb_rep_end",
              "test_commit_hb_rep_random"],
    "pkg": ["ogv_pkg.sv", "ogv_axis_if.sv", "ogv_alloc_if.sv", "ogv_cpl_if.sv",
            "ogv_buserr_if.sv", "ogv_ctl_if.sv", "ogv_fof_if.sv", "ogv_hb_if.sv", "ogv_fault_if.sv"],
    # the history buffer's common cells (as the commit bench: first-entry
    # finders, RAM wrapper with the macro models, SECDED decoder)
    "lists": ["dv/tests/commit/cells.f", "rtl/common/macro_models.f", "rtl/commit/commit.f",
              "rtl/commit/commit_chk.f"],
    # record layouts of the front-end bench, SECDED reference of the common cells
    "pythonpath": [HERE, HERE.parent / "cmd", HERE.parent / "common"],
    "build": "commit_hb",
}

if __name__ == "__main__":
    sys.exit(unit_runner.main(BENCH, __doc__.splitlines()[0]))
