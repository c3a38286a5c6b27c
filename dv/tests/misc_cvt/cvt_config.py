"""Settings the runner passes to the converter tests through the environment."""

import json
import os
import pathlib

HERE = pathlib.Path(__file__).resolve().parent

# Random conversions per (source, destination) pair (run.py sets the mode's count).
RANDOM_PER_PAIR = int(os.environ.get("CVT_RANDOM_PER_PAIR", "500"))
CASES_DIR = pathlib.Path(os.environ.get("CVT_CASES_DIR", HERE.parent / "cases" / "misc_cvt"))
SUMMARY_DIR = pathlib.Path(os.environ.get("CVT_SUMMARY_DIR", "."))

SEEDS = {
    "mix": 0x0C57_0001,
    "operands": 0x0C57_0002,
    "pipeline": 0x0C57_0003,
}


def write_summary(test_name, stats):
    SUMMARY_DIR.mkdir(parents=True, exist_ok=True)
    (SUMMARY_DIR / f"{test_name}.json").write_text(json.dumps(stats.as_dict(), indent=1))


def finish(dut, test_name, stats, extra_errors=()):
    dut._log.info("%s counts:\n%s", test_name, stats.table())
    write_summary(test_name, stats)
    errors = list(stats.errors) + list(extra_errors)
    assert not errors, f"{test_name}: {len(errors)} errors (first: {errors[0]})"
