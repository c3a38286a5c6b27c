#!/usr/bin/env python3
"""Runner of the command front-end unit tests.

Builds the harness ogv_cmd_tb with Verilator (assertions on, random initial
state) for each shipped configuration, runs every test module and exits
non-zero on any failure, including a build or simulation that does not run.

    python dv/tests/cmd/run.py [--config 0|1] [--build DIR]
"""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

import unit_runner  # noqa: E402

BENCH = {
    "here": HERE,
    "toplevel": "ogv_cmd_tb",
    "tests": ["test_cmd_random", "test_cmd_legality", "test_cmd_setvl", "test_cmd_flush",
              "test_cmd_watchdog", "test_cmd_throughput", "test_cmd_fof"],
    "pkg": ["ogv_pkg.sv", "ogv_axis_if.sv", "ogv_uop_if.sv", "ogv_ctl_if.sv", "ogv_fof_if.sv",
            "ogv_regs_if.sv", "ogv_fault_if.sv"],
    "lists": ["rtl/cmd/cmd.f", "rtl/cmd/cmd_chk.f"],
    "pythonpath": [HERE],
    "build": "cmd_tests",
}

if __name__ == "__main__":
    sys.exit(unit_runner.main(BENCH, __doc__.splitlines()[0]))
