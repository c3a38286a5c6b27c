"""Settings the runner passes to the divide lane tests through the environment."""

import json
import os
import pathlib

HERE = pathlib.Path(__file__).resolve().parent

# Random elements per format and operation (run.py sets the CI or --full count).
RANDOM_ELEMS = int(os.environ.get("DIV_RANDOM_ELEMS", "2000"))
# Directed case tables.
CASES_DIR = pathlib.Path(os.environ.get("DIV_CASES_DIR", HERE.parent / "cases" / "divsqrt"))
# Where each test writes its counts and latencies for the runner's summary.
SUMMARY_DIR = pathlib.Path(os.environ.get("DIV_SUMMARY_DIR", "."))
# Latency L of the chapter's table (division, square root) when an element
# iterates, and when every active element is a special case; format codes
# 0 FP64, 1 FP32, 2 FP16, 3 BF16.
CHAPTER_LAT = {0: (32, 29), 1: (18, 14), 2: (11, 8), 3: (10, 6)}
SPECIAL_LAT = 4
# Cycles without any handshake, with an operation outstanding, that count as a hang.
HANG_CYCLES = 2000

# Named seeds: one stream per format and operation, and one each for the
# operation mix, the back-pressure, the flush and the residue tests.
SEEDS = {
    "mix": 0x0D17_0001,
    "ready": 0x0D17_0002,
    "flush": 0x0D17_0003,
    "residue": 0x0D17_0004,
    "latency": 0x0D17_0005,
    "backpressure": 0x0D17_0006,
    "FP64": 0x0D17_6401,
    "FP32": 0x0D17_3201,
    "FP16": 0x0D17_1601,
    "BF16": 0x0D17_BF01,
}


def write_summary(test_name, stats):
    SUMMARY_DIR.mkdir(parents=True, exist_ok=True)
    (SUMMARY_DIR / f"{test_name}.json").write_text(json.dumps(stats.as_dict(), indent=1))


def finish(dut, test_name, stats, extra_errors=()):
    """Log and store the counts, then fail the test on any error."""
    dut._log.info("%s counts:\n%s", test_name, stats.table())
    write_summary(test_name, stats)
    errors = list(stats.errors) + list(extra_errors)
    for e in errors:
        dut._log.error("%s: %s", test_name, e)
    assert not errors, f"{test_name}: {len(errors)} errors (first: {errors[0]})"
